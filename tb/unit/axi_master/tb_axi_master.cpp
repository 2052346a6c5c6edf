// Unit test of kudu_axi_master against the AXI4 subset of the specification (section 9)
// and its port contract: a C++ AXI slave with random latency and backpressure on all five
// channels, two scripted read clients (descriptor, prefetch) and a write client.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_axi_master.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kBurstLen = 8;              // BURST_LEN of the build
constexpr int kMaxOutstanding = 4;        // per direction (spec 9)
constexpr int kDescBeats = 16;
constexpr uint32_t kAxSize = 3;           // 8 bytes per beat
constexpr uint32_t kBurstIncr = 1;
constexpr long kCycles = 400'000;         // random traffic
constexpr long kWatchdogCycles = 600'000;
constexpr long kDrainLimit = 20'000;

uint64_t beat_data(uint64_t addr) {  // what the slave's memory holds at addr
  uint64_t x = addr * 0x9E3779B97F4A7C15ull;
  return x ^ (x >> 29) ^ 0x5bd1e995ull;
}

struct ReadReq {
  int port;  // 0 descriptor, 1 prefetch
  uint64_t addr;
  int len;
  int tag;
};
struct ExpBeat {
  uint64_t data;
  bool last, err;
  int tag;
  bool answered;  // the slave has returned this beat
  long answered_at;  // cycle of its R handshake
};
struct SlaveRead {
  uint64_t addr;
  int len, beat;
  long ready_at;
  int port;
};
struct WriteReq {
  uint64_t addr;
  int len;
  std::vector<uint64_t> data;
};
struct SlaveWrite {
  uint64_t addr;
  int len;
  bool aw_seen = false;
  int w_beats = 0;
  long b_at = -1;
  int resp = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv);
  int run();
  VerilatedContext* context() { return ctx_.get(); }

 private:
  template <typename... Args>
  void check(bool ok, const char* fmt, Args... args) {
    checker_.expect(ok, fmt, args...);
  }
  long rnd(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  void cycle();
  void reset_bench(int cycles);
  ReadReq new_read(int port);
  WriteReq new_write();
  uint64_t aligned_addr(int len);

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vkudu_tb_axi_master> dut_;
  std::mt19937_64 rng_;
  kudu_unit::Checker checker_{"unit_axi_master", 300};
  kudu_unit::Watchdog watchdog_{checker_, kWatchdogCycles};
  long cyc_ = 0;
  bool traffic_ = true;
  long reset_until_ = 0;

  // attributes
  uint32_t rd_cache_ = 3, rd_prot_ = 2, wr_cache_ = 7, wr_prot_ = 1;
  // backpressure profile, changed now and then
  double p_ar_ = 0.7, p_aw_ = 0.7, p_w_ = 0.7, p_r_ = 0.7;
  int lat_max_ = 20;
  // read clients
  bool desc_pending_ = false, pf_pending_ = false;
  ReadReq desc_req_{}, pf_req_{};
  std::deque<ReadReq> rd_order_;          // accepted client requests, in order
  std::deque<ExpBeat> exp_beats_[2];      // beats each client should get, in order
  int rd_in_flight_ = 0;                  // accepted, last beat not yet delivered
  // slave read side
  std::deque<SlaveRead> slave_reads_;
  int rd_outstanding_ = 0;                // AR accepted, RLAST not yet
  // write client
  bool wr_pending_ = false;
  WriteReq wr_req_{};
  std::deque<WriteReq> wr_data_q_;        // accepted requests whose data is still to send
  int wr_data_beat_ = 0;
  std::deque<WriteReq> wr_order_;         // accepted, AW not yet at the slave
  std::deque<std::pair<uint64_t, bool>> exp_w_;  // data and WLAST the slave should see
  std::deque<SlaveWrite> slave_writes_;   // AW accepted at the slave, in order
  int w_total_ = 0;
  std::deque<std::pair<bool, long>> exp_wr_resp_;  // BRESP error, cycle of the B handshake
  int wr_in_flight_ = 0;
  int wr_outstanding_ = 0;                // AW accepted, B not yet
  // previous cycle, for stability and idle checks
  bool ar_hold_ = false, aw_hold_ = false, w_hold_ = false;
  uint64_t ar_prev_[9]{}, aw_prev_[9]{}, w_prev_[3]{};
  int rd_flight_prev_ = 0, wr_flight_prev_ = 0;

  // figures
  long reads_ = 0, writes_ = 0, beats_ = 0, rd_err_beats_ = 0, wr_errs_ = 0, resets_ = 0;
  int max_rd_out_ = 0, max_wr_out_ = 0;
  // Handshake at the slave to the client's strobe: a fixed delay, so that the
  // abort cycle of a bus error is fixed (spec 8.1).
  long r_delay_min_ = 1L << 40, r_delay_max_ = -1, b_delay_min_ = 1L << 40, b_delay_max_ = -1;
};

Bench::Bench(int argc, char** argv) : ctx_(new VerilatedContext), rng_(0xa71u) {
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);  // an RTL assertion fails the run but does not stop it
  ctx_->errorLimit(1000000);
  rng_.seed(kudu_unit::plusarg_u64(ctx_.get(), "seed", 0xa71u));
  checker_.set_kind_cap(3);
  dut_.reset(new Vkudu_tb_axi_master(ctx_.get()));
}

// An 8-byte aligned burst start that keeps the burst inside one 4 KB page.
uint64_t Bench::aligned_addr(int len) {
  uint64_t bytes = 8ull * (len + 1);
  uint64_t page = (rng_() & 0xFFFFFull) << 12;
  uint64_t offset;
  if (chance(0.2)) offset = 4096 - bytes;  // ends exactly at the page boundary
  else offset = (rng_() % ((4096 - bytes) / 8 + 1)) * 8;
  return (page + offset) & 0xFFFFFFFFull;
}

ReadReq Bench::new_read(int port) {
  ReadReq req;
  req.port = port;
  if (port == 0) {
    req.len = kDescBeats - 1;  // one 16-beat burst, 128-byte aligned
    req.addr = (rng_() & 0xFFFFFFFFull) & ~0x7Full;
    req.tag = 0;
  } else {
    req.len = static_cast<int>(rnd(0, kBurstLen - 1));
    req.addr = aligned_addr(req.len);
    req.tag = static_cast<int>(rnd(0, 2));
  }
  return req;
}

WriteReq Bench::new_write() {
  WriteReq req;
  req.len = static_cast<int>(chance(0.3) ? 3 : rnd(0, kBurstLen - 1));  // 3: a 32-byte status record
  req.addr = aligned_addr(req.len);
  for (int i = 0; i <= req.len; ++i) req.data.push_back(rng_());
  return req;
}

void Bench::reset_bench(int cycles) {
  reset_until_ = cyc_ + cycles;
  desc_pending_ = pf_pending_ = wr_pending_ = false;
  rd_order_.clear();
  exp_beats_[0].clear();
  exp_beats_[1].clear();
  slave_reads_.clear();
  wr_data_q_.clear();
  wr_order_.clear();
  exp_w_.clear();
  slave_writes_.clear();
  exp_wr_resp_.clear();
  rd_in_flight_ = wr_in_flight_ = rd_outstanding_ = wr_outstanding_ = 0;
  wr_data_beat_ = 0;
  w_total_ = 0;
  ar_hold_ = aw_hold_ = w_hold_ = false;
  rd_flight_prev_ = wr_flight_prev_ = 0;
}

void Bench::cycle() {
  auto* d = dut_.get();
  long c = cyc_;
  bool in_reset = c < reset_until_;
  // Reset in operation: rst_ni falls and rises away from the clock edge.
  if (in_reset) kudu_unit::assert_reset(d);
  else if (!d->rst_ni) kudu_unit::release_reset(d);

  // ----- drive: attributes only change with nothing in flight -----
  if (!in_reset && rd_in_flight_ == 0 && wr_in_flight_ == 0 && !desc_pending_ && !pf_pending_ &&
      !wr_pending_ && chance(0.02)) {
    rd_cache_ = rnd(0, 15);
    rd_prot_ = rnd(0, 7);
    wr_cache_ = rnd(0, 15);
    wr_prot_ = rnd(0, 7);
  }
  if (chance(0.001)) {
    p_ar_ = chance(0.3) ? 1.0 : 0.1 + 0.9 * chance(0.5);
    p_aw_ = chance(0.3) ? 1.0 : 0.1 + 0.9 * chance(0.5);
    p_w_ = chance(0.3) ? 1.0 : 0.1 + 0.9 * chance(0.5);
    p_r_ = chance(0.3) ? 1.0 : 0.2 + 0.8 * chance(0.5);
    lat_max_ = chance(0.5) ? 3 : 60;
  }
  d->rd_cache_i = rd_cache_;
  d->rd_prot_i = rd_prot_;
  d->wr_cache_i = wr_cache_;
  d->wr_prot_i = wr_prot_;

  // clients
  if (!in_reset && traffic_) {
    if (!desc_pending_ && chance(0.01)) {
      desc_req_ = new_read(0);
      desc_pending_ = true;
    }
    if (!pf_pending_ && chance(0.3)) {
      pf_req_ = new_read(1);
      pf_pending_ = true;
    }
    if (!wr_pending_ && chance(0.2)) {
      wr_req_ = new_write();
      wr_pending_ = true;
    }
  }
  d->desc_req_valid_i = desc_pending_;
  d->desc_req_addr_i = static_cast<uint32_t>(desc_req_.addr);
  d->desc_req_len_i = desc_req_.len;
  d->pf_req_valid_i = pf_pending_;
  d->pf_req_addr_i = static_cast<uint32_t>(pf_req_.addr);
  d->pf_req_len_i = pf_req_.len;
  d->pf_req_tag_i = pf_req_.tag;
  d->wr_req_valid_i = wr_pending_;
  d->wr_req_addr_i = static_cast<uint32_t>(wr_req_.addr);
  d->wr_req_len_i = wr_req_.len;
  // Write data of accepted requests, in order, the client's data is all there.
  bool wdata = !wr_data_q_.empty() && chance(0.85) && !in_reset;
  d->wr_data_valid_i = wdata;
  d->wr_data_i = wdata ? wr_data_q_.front().data[wr_data_beat_] : rng_();
  d->wr_data_last_i = wdata && wr_data_beat_ == wr_data_q_.front().len;

  // slave: ready on AR, AW, W at random; R and B after a latency, R with gaps
  d->ar_ready_i = chance(p_ar_);
  d->aw_ready_i = chance(p_aw_);
  d->w_ready_i = chance(p_w_);
  bool r_now = !slave_reads_.empty() && c >= slave_reads_.front().ready_at && chance(p_r_) && !in_reset;
  int r_resp = 0;
  if (r_now) {
    SlaveRead& sr = slave_reads_.front();
    r_resp = chance(0.9) ? 0 : static_cast<int>(rnd(1, 3));  // EXOKAY 1 is not an error
    d->r_data_i = beat_data(sr.addr + 8ull * sr.beat);
    d->r_last_i = sr.beat == sr.len;
  } else {
    d->r_data_i = rng_();
    d->r_last_i = chance(0.5);
  }
  d->r_valid_i = r_now;
  d->r_resp_i = r_now ? r_resp : static_cast<int>(rnd(0, 3));
  d->r_id_i = 0;
  bool b_now = !slave_writes_.empty() && slave_writes_.front().b_at >= 0 &&
               c >= slave_writes_.front().b_at && !in_reset;
  d->b_valid_i = b_now;
  d->b_resp_i = b_now ? slave_writes_.front().resp : static_cast<int>(rnd(0, 3));
  d->b_id_i = 0;
  d->eval();

  // ----- check -----
  if (!in_reset) {
    check(d->r_ready_o && d->b_ready_o, "RREADY %d BREADY %d, both must be high", d->r_ready_o,
          d->b_ready_o);
    // Valid and payload hold until the handshake (AXI).
    uint64_t ar_now[9] = {d->ar_id_o, d->ar_addr_o, d->ar_len_o, d->ar_size_o, d->ar_burst_o,
                          d->ar_lock_o, d->ar_cache_o, d->ar_prot_o, d->ar_qos_o};
    uint64_t aw_now[9] = {d->aw_id_o, d->aw_addr_o, d->aw_len_o, d->aw_size_o, d->aw_burst_o,
                          d->aw_lock_o, d->aw_cache_o, d->aw_prot_o, d->aw_qos_o};
    uint64_t w_now[3] = {d->w_data_o, d->w_strb_o, d->w_last_o};
    if (ar_hold_)
      check(d->ar_valid_o && std::equal(ar_now, ar_now + 9, ar_prev_), "AR dropped or changed");
    if (aw_hold_)
      check(d->aw_valid_o && std::equal(aw_now, aw_now + 9, aw_prev_), "AW dropped or changed");
    if (w_hold_) check(d->w_valid_o && std::equal(w_now, w_now + 3, w_prev_), "W dropped or changed");
    std::copy(ar_now, ar_now + 9, ar_prev_);
    std::copy(aw_now, aw_now + 9, aw_prev_);
    std::copy(w_now, w_now + 3, w_prev_);
    ar_hold_ = d->ar_valid_o && !d->ar_ready_i;
    aw_hold_ = d->aw_valid_o && !d->aw_ready_i;
    w_hold_ = d->w_valid_o && !d->w_ready_i;

    // Idle outputs: low while anything is in flight, high once nothing is (a cycle of
    // slack at each change, as the outputs are registered).
    int rd_flight_start = rd_in_flight_, wr_flight_start = wr_in_flight_;
    if (rd_flight_prev_ > 0 && rd_flight_start > 0) check(!d->rd_idle_o, "rd_idle_o with reads in flight");
    if (rd_flight_prev_ == 0 && rd_flight_start == 0) check(d->rd_idle_o, "rd_idle_o low with nothing in flight");
    if (wr_flight_prev_ > 0 && wr_flight_start > 0) check(!d->wr_idle_o, "wr_idle_o with writes in flight");
    if (wr_flight_prev_ == 0 && wr_flight_start == 0) check(d->wr_idle_o, "wr_idle_o low with nothing in flight");

    // Client request handshakes.
    if (desc_pending_ && d->desc_req_ready_o) {
      rd_order_.push_back(desc_req_);
      desc_pending_ = false;
      ++rd_in_flight_;
    }
    if (pf_pending_ && d->pf_req_ready_o) {
      rd_order_.push_back(pf_req_);
      pf_pending_ = false;
      ++rd_in_flight_;
    }
    if (wr_pending_ && d->wr_req_ready_o) {
      wr_order_.push_back(wr_req_);
      wr_data_q_.push_back(wr_req_);
      wr_pending_ = false;
      ++wr_in_flight_;
    }
    if (wdata && d->wr_data_ready_o) {
      WriteReq& head = wr_data_q_.front();
      exp_w_.push_back({head.data[wr_data_beat_], wr_data_beat_ == head.len});
      if (++wr_data_beat_ > head.len) {
        wr_data_beat_ = 0;
        wr_data_q_.pop_front();
      }
    }

    // AR at the slave: attributes, order, outstanding limit.
    if (d->ar_valid_o && d->ar_ready_i) {
      check(rd_outstanding_ < kMaxOutstanding, "fifth outstanding read burst");
      check(d->ar_id_o == 0 && d->ar_size_o == kAxSize && d->ar_burst_o == kBurstIncr &&
                d->ar_lock_o == 0 && d->ar_qos_o == 0 && d->ar_cache_o == rd_cache_ &&
                d->ar_prot_o == rd_prot_,
            "AR attributes id %d size %d burst %d lock %d qos %d cache %d prot %d, expected 0 3 1 "
            "0 0 %u %u",
            d->ar_id_o, d->ar_size_o, d->ar_burst_o, d->ar_lock_o, d->ar_qos_o, d->ar_cache_o,
            d->ar_prot_o, rd_cache_, rd_prot_);
      bool ok = !rd_order_.empty();
      check(ok, "AR without a client request");
      if (ok) {
        ReadReq req = rd_order_.front();
        rd_order_.pop_front();
        check(d->ar_addr_o == req.addr && d->ar_len_o == static_cast<uint32_t>(req.len),
              "AR addr 0x%08x len %d, expected 0x%08llx %d (client %d)", d->ar_addr_o, d->ar_len_o,
              static_cast<unsigned long long>(req.addr), req.len, req.port);
        slave_reads_.push_back({req.addr, req.len, 0, c + rnd(1, lat_max_), req.port});
        // The beats this burst owes its client; error bits are filled in as they go.
        for (int i = 0; i <= req.len; ++i)
          exp_beats_[req.port].push_back(
              {beat_data(req.addr + 8ull * i), i == req.len, false, req.tag, false, -1});
      }
      ++rd_outstanding_;
      ++reads_;
      max_rd_out_ = std::max(max_rd_out_, rd_outstanding_);
    }
    // R handshake: note the error bit on the beat the client is owed.
    if (r_now && d->r_ready_o) {
      SlaveRead& sr = slave_reads_.front();
      // Responses are in AR order: this is the oldest unanswered beat of the burst's client.
      for (auto& eb : exp_beats_[sr.port]) {
        if (!eb.answered) {
          eb.answered = true;
          eb.answered_at = c;
          eb.err = (r_resp & 2) != 0;
          break;
        }
      }
      ++beats_;
      if (r_resp & 2) ++rd_err_beats_;
      if (++sr.beat > sr.len) {
        slave_reads_.pop_front();
        --rd_outstanding_;
      }
    }
    // Beats at the clients: right port, in order, data, last, err = RRESP[1], tag.
    auto take = [&](int port, bool valid, uint64_t data, bool last, bool err, int tag) {
      if (!valid) return;
      bool ok = !exp_beats_[port].empty() && exp_beats_[port].front().answered;
      check(ok, "%s beat with nothing owed to that port", port ? "prefetch" : "descriptor");
      if (!ok) return;
      ExpBeat eb = exp_beats_[port].front();
      exp_beats_[port].pop_front();
      check(data == eb.data && last == eb.last && err == eb.err,
            "%s beat data %016llx last %d err %d, expected %016llx %d %d",
            port ? "prefetch" : "descriptor", static_cast<unsigned long long>(data), last, err,
            static_cast<unsigned long long>(eb.data), eb.last, eb.err);
      if (port == 1) check(tag == eb.tag, "prefetch beat tag %d, expected %d", tag, eb.tag);
      r_delay_min_ = std::min(r_delay_min_, c - eb.answered_at);
      r_delay_max_ = std::max(r_delay_max_, c - eb.answered_at);
      if (last) --rd_in_flight_;
    };
    take(0, d->desc_beat_valid_o, d->desc_beat_data_o, d->desc_beat_last_o, d->desc_beat_err_o, 0);
    take(1, d->pf_beat_valid_o, d->pf_beat_data_o, d->pf_beat_last_o, d->pf_beat_err_o, d->pf_beat_tag_o);

    // AW at the slave.
    if (d->aw_valid_o && d->aw_ready_i) {
      check(wr_outstanding_ < kMaxOutstanding, "fifth outstanding write burst");
      check(d->aw_id_o == 0 && d->aw_size_o == kAxSize && d->aw_burst_o == kBurstIncr &&
                d->aw_lock_o == 0 && d->aw_qos_o == 0 && d->aw_cache_o == wr_cache_ &&
                d->aw_prot_o == wr_prot_,
            "AW attributes id %d size %d burst %d lock %d qos %d cache %d prot %d, expected 0 3 1 "
            "0 0 %u %u",
            d->aw_id_o, d->aw_size_o, d->aw_burst_o, d->aw_lock_o, d->aw_qos_o, d->aw_cache_o,
            d->aw_prot_o, wr_cache_, wr_prot_);
      bool ok = !wr_order_.empty();
      check(ok, "AW without a client request");
      if (ok) {
        WriteReq req = wr_order_.front();
        wr_order_.pop_front();
        check(d->aw_addr_o == req.addr && d->aw_len_o == static_cast<uint32_t>(req.len),
              "AW addr 0x%08x len %d, expected 0x%08llx %d", d->aw_addr_o, d->aw_len_o,
              static_cast<unsigned long long>(req.addr), req.len);
        SlaveWrite sw;
        sw.addr = req.addr;
        sw.len = req.len;
        sw.aw_seen = true;
        slave_writes_.push_back(sw);
      }
      ++wr_outstanding_;
      ++writes_;
      max_wr_out_ = std::max(max_wr_out_, wr_outstanding_);
    }
    // W at the slave: data in order, all strobes, WLAST on the burst's last beat.
    if (d->w_valid_o && d->w_ready_i) {
      bool ok = !exp_w_.empty();
      check(ok, "W beat the client never gave");
      if (ok) {
        auto want = exp_w_.front();
        exp_w_.pop_front();
        check(d->w_data_o == want.first && d->w_last_o == want.second && d->w_strb_o == 0xFF,
              "W data %016llx last %d strb %02x, expected %016llx %d ff",
              static_cast<unsigned long long>(d->w_data_o), d->w_last_o, d->w_strb_o,
              static_cast<unsigned long long>(want.first), want.second);
        if (want.second) ++w_total_;  // one more burst with all its data at the slave
      }
    }
    // B is due once a burst has both its AW and all its W beats (W may come first).
    for (auto& sw : slave_writes_) {
      if (sw.b_at >= 0) continue;
      if (w_total_ == 0) break;
      --w_total_;
      sw.b_at = c + rnd(1, lat_max_);
      sw.resp = chance(0.9) ? 0 : static_cast<int>(rnd(1, 3));
    }
    // B: to the write client with err = BRESP[1], in order.
    if (b_now && d->b_ready_o) {
      exp_wr_resp_.push_back({(slave_writes_.front().resp & 2) != 0, c});
      if (slave_writes_.front().resp & 2) ++wr_errs_;
      slave_writes_.pop_front();
      --wr_outstanding_;
    }
    if (d->wr_resp_valid_o) {
      bool ok = !exp_wr_resp_.empty();
      check(ok, "write response with none owed");
      if (ok) {
        check(d->wr_resp_err_o == exp_wr_resp_.front().first, "write response err %d, expected %d",
              d->wr_resp_err_o, exp_wr_resp_.front().first);
        b_delay_min_ = std::min(b_delay_min_, c - exp_wr_resp_.front().second);
        b_delay_max_ = std::max(b_delay_max_, c - exp_wr_resp_.front().second);
        exp_wr_resp_.pop_front();
        --wr_in_flight_;
      }
    }
    rd_flight_prev_ = rd_flight_start;
    wr_flight_prev_ = wr_flight_start;
  } else {
    check(!d->ar_valid_o && !d->aw_valid_o && !d->w_valid_o, "AXI valid during reset");
  }

  watchdog_.tick();
  kudu_unit::clock_cycle(d);
  ++cyc_;
}

int Bench::run() {
  auto* d = dut_.get();
  d->clk_i = 0;
  reset_bench(5);
  long next_reset = rnd(20'000, 60'000);
  while (cyc_ < kCycles) {
    // Reset in operation: the AXI slave side is reset with the block.
    if (cyc_ == next_reset) {
      reset_bench(static_cast<int>(rnd(1, 4)));
      ++resets_;
      next_reset = cyc_ + rnd(20'000, 80'000);
    }
    cycle();
  }
  // Drain: no new requests; every owed beat and response must arrive.
  traffic_ = false;
  long drain_end = cyc_ + kDrainLimit;
  while (cyc_ < drain_end && cyc_ < kWatchdogCycles) {
    cycle();
    bool empty = !desc_pending_ && !pf_pending_ && !wr_pending_ && rd_in_flight_ == 0 &&
                 wr_in_flight_ == 0 && exp_beats_[0].empty() && exp_beats_[1].empty() &&
                 exp_wr_resp_.empty();
    if (empty && cyc_ > drain_end - kDrainLimit + 10) {
      for (int i = 0; i < 5; ++i) cycle();
      check(d->rd_idle_o && d->wr_idle_o, "not idle after the drain");
      break;
    }
  }
  check(exp_beats_[0].empty() && exp_beats_[1].empty() && exp_wr_resp_.empty() &&
            rd_in_flight_ == 0 && wr_in_flight_ == 0,
        "traffic left after the drain: %zu/%zu beats, %zu responses owed", exp_beats_[0].size(),
        exp_beats_[1].size(), exp_wr_resp_.size());
  checker_.expect_no_rtl_errors(ctx_.get());
  dut_->final();
  std::printf("MEASURED axi_master_read_bursts %ld (beats %ld, error beats %ld)\n", reads_, beats_,
              rd_err_beats_);
  std::printf("MEASURED axi_master_write_bursts %ld (error responses %ld), resets %ld\n", writes_,
              wr_errs_, resets_);
  std::printf("MEASURED axi_master_r_to_client_cycles min %ld max %ld, b_to_client_cycles min %ld max %ld\n",
              r_delay_min_, r_delay_max_, b_delay_min_, b_delay_max_);
  check(r_delay_min_ == r_delay_max_ && b_delay_min_ == b_delay_max_,
        "R and B handshakes reach the clients after a fixed delay (R %ld..%ld, B %ld..%ld)", r_delay_min_,
        r_delay_max_, b_delay_min_, b_delay_max_);
  std::printf("MEASURED axi_master_max_outstanding read %d write %d (spec limit %d)\n", max_rd_out_,
              max_wr_out_, kMaxOutstanding);
  checker_.expect(checker_.checks() > 100000, "more than 100000 checks (%ld)", checker_.checks());
  checker_.expect(reads_ > 1000 && writes_ > 1000, "more than 1000 read and write bursts (%ld, %ld)", reads_,
                  writes_);
  return checker_.finish(std::to_string(cyc_) + " cycles");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h);
  // Checker::finish writes it at the end.
  kudu_cov::arm(bench.context());
  return bench.run();
}
