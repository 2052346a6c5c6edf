// Top-level harness of kudu-llrf: clocks kudu_tb_top against the AXI4 memory model, the host
// model, an ADC model with the configured pipeline delay and an external cavity, runs the pulse
// program of one case file (tests/cases/<case>.case), checks every pulse against the bit-true
// model and measures the specification's targets.
#include <verilated.h>

#include "coverage_write.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkudu_tb_top.h"
#include "axi_mem.h"
#include "host.h"
#include "kudu_model.h"
#include "reset_values.h"
#include "scoreboard.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_tb::AxiEvent;
using kudu_tb::AxiMasterOut;
using kudu_tb::AxiMem;
using kudu_tb::AxiSlaveOut;
using kudu_tb::Host;
using kudu_tb::MonObs;
using kudu_tb::Pulse;
using kudu_tb::PulseExpect;
using kudu_tb::Scoreboard;
using kudu_tb::StatusOut;
namespace flag = kudu_tb;

namespace {

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int64_t kFullScale = int64_t{1} << (kDataW - 1);
constexpr uint64_t kMemBytes = 8ull << 20;
constexpr int kTrigHighCycles = 6;
constexpr int kBusyRiseLimit = 12;           // trigger to busy_o: synchronizer plus edge
constexpr int kMaxStrobeToDac = 32;          // specification target
constexpr int kIrqAfterStatusLimit = 8;      // status B response to irq_o
constexpr int kCyclesPerUs = 500;            // 500 MHz clock
constexpr int kSeenToZero = 3;               // abort seen in c: DAC zero at c + 3 (8.1)
constexpr int kMaxAdcDelay = 14;
constexpr uint64_t kForever = ~uint64_t{0};  // an interlock level with no release yet
constexpr double kTwoPi = 6.283185307179586;
constexpr double kSampleT = 1e-6;            // case files give frequencies at T = 1 us

int64_t sext(uint64_t raw, int width) {
  const uint64_t mask = (uint64_t{1} << width) - 1;
  const uint64_t sign = uint64_t{1} << (width - 1);
  const uint64_t value = raw & mask;
  return static_cast<int64_t>((value ^ sign)) - static_cast<int64_t>(sign);
}

int64_t clamp_bits(double value, int width) {
  const double hi = std::ldexp(1.0, width - 1) - 1;
  const double lo = -std::ldexp(1.0, width - 1);
  return static_cast<int64_t>(std::max(lo, std::min(hi, std::floor(value + 0.5))));
}
// Number formats of specification section 6.
int64_t q_data(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 1), kDataW); }
int64_t q_gain(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 9), kDataW); }
int64_t e_fmt(double value) { return clamp_bits(value * std::ldexp(1.0, 34), 32); }
int64_t slope_fmt(double value) { return clamp_bits(value * std::ldexp(1.0, 46), 32); }
Cplx c_data(std::complex<double> value) { return {q_data(value.real()), q_data(value.imag())}; }

struct CaseFailed : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// ---------------------------------------------------------------------------
// Case files. The format is described in tests/cases/README.
// ---------------------------------------------------------------------------
struct Command {
  std::string name;
  std::map<std::string, std::string> args;
  std::string where;  // file:line
};

std::vector<Command> read_case(const std::string& dir, const std::string& file, int depth = 0) {
  if (depth > 8) throw CaseFailed("include nesting too deep at " + file);
  std::ifstream in(dir + "/" + file);
  if (!in) throw CaseFailed("cannot read case file " + dir + "/" + file);
  std::vector<Command> commands;
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    ++number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line = line.substr(0, hash);
    std::istringstream words(line);
    Command command;
    command.where = file + ":" + std::to_string(number);
    if (!(words >> command.name)) continue;
    std::string word;
    std::vector<std::string> plain;
    while (words >> word) {
      const size_t equal = word.find('=');
      if (equal == std::string::npos || equal == 0) {
        plain.push_back(word);
        continue;
      }
      command.args[word.substr(0, equal)] = word.substr(equal + 1);
    }
    if (command.name == "include") {
      if (plain.size() != 1 || !command.args.empty()) {
        throw CaseFailed(command.where + ": include takes one file name");
      }
      const std::string name = plain[0].find('.') == std::string::npos ? plain[0] + ".params"
                                                                        : plain[0];
      for (Command& inner : read_case(dir, name, depth + 1)) commands.push_back(inner);
      continue;
    }
    if (!plain.empty()) throw CaseFailed(command.where + ": '" + plain[0] + "' is not key=value");
    commands.push_back(command);
  }
  return commands;
}

// Typed access to a command's keys (over the case's defaults); every key must be used.
class Args {
 public:
  Args(const std::map<std::string, std::string>& defaults, const Command& command)
      : values_(defaults), where_(command.where) {
    for (const auto& entry : command.args) {
      values_[entry.first] = entry.second;
      own_.insert(entry.first);
    }
  }
  const std::string& where() const { return where_; }
  bool has(const std::string& key) const { return values_.count(key) != 0; }
  void set(const std::string& key, const std::string& value) {
    values_[key] = value;
    own_.insert(key);
  }
  std::string str(const std::string& key, const std::string& fallback) {
    used_.insert(key);
    const auto found = values_.find(key);
    return found == values_.end() ? fallback : found->second;
  }
  int64_t integer(const std::string& key, int64_t fallback) {
    const std::string text = str(key, "");
    if (text.empty()) return fallback;
    try {
      size_t used = 0;
      const long long value = std::stoll(text, &used, 0);
      if (used != text.size()) throw std::invalid_argument(text);
      return value;
    } catch (const std::exception&) {
      throw CaseFailed(where_ + ": " + key + "=" + text + " is not an integer");
    }
  }
  double real(const std::string& key, double fallback) {
    const std::string text = str(key, "");
    if (text.empty()) return fallback;
    return parse_real(key, text);
  }
  bool flag(const std::string& key, bool fallback) { return integer(key, fallback ? 1 : 0) != 0; }
  // A number in a fixed-point format of 2^frac per unit: a real, or an integer LSB count
  // written with an L suffix.
  int64_t fixed(const std::string& key, int frac, int width, int64_t fallback) {
    const std::string text = str(key, "");
    if (text.empty()) return fallback;
    return parse_fixed(key, text, frac, width);
  }
  // A complex number, "re,im" or "magnitude@phase" (radians), each part as in fixed().
  Cplx cplx(const std::string& key, int frac, int width, const Cplx& fallback) {
    const std::string text = str(key, "");
    if (text.empty()) return fallback;
    const size_t at = text.find('@');
    if (at != std::string::npos) {
      const double magnitude = parse_real(key, text.substr(0, at));
      const double phase = parse_real(key, text.substr(at + 1));
      const std::complex<double> value = std::polar(magnitude, phase);
      return {clamp_bits(value.real() * std::ldexp(1.0, frac), width),
              clamp_bits(value.imag() * std::ldexp(1.0, frac), width)};
    }
    const size_t comma = text.find(',');
    if (comma == std::string::npos) throw CaseFailed(where_ + ": " + key + " is not complex");
    return {parse_fixed(key, text.substr(0, comma), frac, width),
            parse_fixed(key, text.substr(comma + 1), frac, width)};
  }
  std::complex<double> cplx_real(const std::string& key, std::complex<double> fallback) {
    const std::string text = str(key, "");
    if (text.empty()) return fallback;
    const size_t at = text.find('@');
    if (at != std::string::npos) {
      return std::polar(parse_real(key, text.substr(0, at)), parse_real(key, text.substr(at + 1)));
    }
    const size_t comma = text.find(',');
    if (comma == std::string::npos) throw CaseFailed(where_ + ": " + key + " is not complex");
    return {parse_real(key, text.substr(0, comma)), parse_real(key, text.substr(comma + 1))};
  }
  std::vector<std::string> list(const std::string& key) {
    std::vector<std::string> items;
    std::string text = str(key, "");
    size_t start = 0;
    while (start < text.size()) {
      const size_t end = std::min(text.find(',', start), text.size());
      if (end > start) items.push_back(text.substr(start, end - start));
      start = end + 1;
    }
    return items;
  }
  // Keys read by a copy (a builtin's pulses) count as read here too.
  void absorb(const Args& other) { used_.insert(other.used_.begin(), other.used_.end()); }
  const std::set<std::string>& used() const { return used_; }
  // Keys the command line itself gave that nothing read: a typo or a key of another command.
  void check_used() const {
    for (const std::string& key : own_) {
      if (used_.count(key) == 0) throw CaseFailed(where_ + ": unknown key '" + key + "'");
    }
  }

 private:
  double parse_real(const std::string& key, const std::string& text) const {
    try {
      size_t used = 0;
      const double value = std::stod(text, &used);
      if (used != text.size()) throw std::invalid_argument(text);
      return value;
    } catch (const std::exception&) {
      throw CaseFailed(where_ + ": " + key + "=" + text + " is not a number");
    }
  }
  int64_t parse_fixed(const std::string& key, const std::string& text, int frac, int width) const {
    if (!text.empty() && text.back() == 'L') {
      const double raw = parse_real(key, text.substr(0, text.size() - 1));
      return clamp_bits(raw, width);
    }
    return clamp_bits(parse_real(key, text) * std::ldexp(1.0, frac), width);
  }

  std::map<std::string, std::string> values_;
  std::set<std::string> own_;
  std::set<std::string> used_;
  std::string where_;
};

// Capture buffers and status slot of one pulse layout.
struct Buffers {
  uint64_t ucap = 0, vcap = 0, status = 0;
  uint32_t words = 0;
};

// Set-point, GAIN and FF tables in memory.
struct Tables {
  uint64_t sp = 0, gain = 0, ff = 0;
  uint32_t entries = 0;
};

// A point in time of a pulse: "s<k>" the tick of sample k, "s<k>+<n>" n cycles after it,
// "s<k>+mid" the middle of sample k, "t+<n>" n cycles after the trigger.
uint64_t parse_when(const std::string& text, const Pulse& pulse, int div, const std::string& where) {
  try {
    if (text.rfind("t+", 0) == 0) return pulse.trig_cycle + std::stoull(text.substr(2));
    if (text.empty() || text[0] != 's') throw std::invalid_argument(text);
    size_t used = 0;
    const long long sample = std::stoll(text.substr(1), &used);
    const std::string rest = text.substr(1 + used);
    int64_t offset = 0;
    if (rest == "+mid") {
      offset = div / 2;
    } else if (!rest.empty()) {
      offset = std::stoll(rest);
    }
    return static_cast<uint64_t>(static_cast<int64_t>(pulse.first_tick_cycle) +
                                 sample * div + offset);
  } catch (const std::exception&) {
    throw CaseFailed(where + ": '" + text + "' is not a time (s<k>[+<n>|+mid] or t+<n>)");
  }
}

// A duration: "<x>us" microseconds at 500 MHz, "<x>s" samples, "<x>c" or "<x>" cycles.
uint64_t parse_duration(const std::string& text, int div, const std::string& where) {
  try {
    size_t used = 0;
    const double value = std::stod(text, &used);
    const std::string unit = text.substr(used);
    if (unit == "us") return static_cast<uint64_t>(std::llround(value * kCyclesPerUs));
    if (unit == "s") return static_cast<uint64_t>(std::llround(value * div));
    if (unit == "c" || unit.empty()) return static_cast<uint64_t>(std::llround(value));
    throw std::invalid_argument(text);
  } catch (const std::exception&) {
    throw CaseFailed(where + ": '" + text + "' is not a duration (<x>us, <x>s or <x>c)");
  }
}

std::pair<std::string, std::string> split_colon(const std::string& text, const std::string& where) {
  const size_t colon = text.rfind(':');
  if (colon == std::string::npos) throw CaseFailed(where + ": '" + text + "' needs <a>:<b>");
  return {text.substr(0, colon), text.substr(colon + 1)};
}

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : ctx_(ctx),
        top(new Vkudu_tb_top{ctx}),
        div(read_param(top.get(), 0)),
        max_samples(read_param(top.get(), 1)),
        burst_len(read_param(top.get(), 2)),
        mem(kMemBytes, seed * 7919u + 11u, burst_len),
        host(mem, seed * 104729u + 3u),
        sb(kudu::Config{kDataW, kStateW}, host, div),
        predictor(div, max_samples, kDataW),
        rng(seed),
        signal_rng(seed * 31u + 77u),
        garbage_rng(seed * 131u + 5u),
        cavity(kudu::Config{kDataW, kStateW}) {}

  static int read_param(Vkudu_tb_top* dut, int which) {
    dut->rst_ni = 0;
    dut->clk_i = 0;
    dut->eval();
    if (which == 0) return static_cast<int>(dut->param_sample_div_o);
    if (which == 1) return static_cast<int>(dut->param_max_samples_o);
    return static_cast<int>(dut->param_burst_len_o);
  }

  // ---------------------------------------------------------------------------
  // Clocking
  // ---------------------------------------------------------------------------
  void step() {
    if (cycle >= watchdog_limit) {
      sb.error(cycle, "watchdog: the case ran past its budget of " +
                          std::to_string(watchdog_limit) + " cycles");
      throw CaseFailed("watchdog");
    }
    prepare_inputs();
    const int landed = host.tick(cycle);
    if (landed > 0) on_host_writes();
    const AxiSlaveOut& slave = mem.drive(cycle);
    apply_inputs(slave);
    top->clk_i = 0;
    top->eval();
    AxiMasterOut master = read_master();
    mem.observe(cycle, master, !rst_n);
    for (const AxiEvent& event : mem.events()) on_axi_event(event);
    monitor();
    top->clk_i = 1;
    top->eval();
    ctx_->timeInc(1);
    ++cycle;
    if (ctx_->gotError() || ctx_->gotFinish()) {
      sb.error(cycle, "RTL assertion failed or $stop/$finish reached (see above)");
      throw CaseFailed("RTL assertion");
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; ++count) step();
  }

  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    const uint64_t stop = cycle + limit;
    while (!done()) {
      if (cycle >= stop) {
        sb.error(cycle, "watchdog: " + what + " not reached within " + std::to_string(limit) +
                            " cycles");
        throw CaseFailed("watchdog");
      }
      step();
    }
  }

  // The next cycle to simulate is `lead` cycles before the middle of a sample period, so that
  // goto_mid() then reaches that middle (lead below half a period).
  void run_to_before_mid(uint64_t lead) {
    run_until(
        [&] {
          if (!seen_strobe) return false;
          uint64_t mid = last_strobe + div / 2;
          while (mid < cycle + lead) mid += div;
          return cycle + lead == mid;
        },
        3ull * div, "before mid-sample");
  }

  // The next cycle to simulate is the middle of a sample period.
  void goto_mid() {
    run_until([&] { return seen_strobe && cycle == last_strobe + div / 2; }, 3ull * div,
              "mid-sample");
  }

  // status_o as the block shows it now.
  StatusOut status_now() const {
    StatusOut status;
    status.rec.tag = top->status_tag_o;
    status.rec.pulse_count = top->status_pulse_count_o;
    status.rec.flags = top->status_flags_o;
    status.rec.abort_index = top->status_abort_index_o;
    status.rec.sat_count = top->status_sat_count_o;
    status.rec.ignored_trigs = top->status_ignored_trigs_o;
    status.rec.emu_sat_count = top->status_emu_sat_count_o;
    status.rec.reserved = top->status_reserved_o;
    status.rec.peak_drive_sq = top->status_peak_drive_sq_o;
    status.rec.peak_field_sq = top->status_peak_field_sq_o;
    status.written = top->status_written_o;
    status.wr_err = top->status_wr_err_o;
    return status;
  }

  // ---------------------------------------------------------------------------
  // Block reset
  // ---------------------------------------------------------------------------
  void reset_block(int cycles) {
    rst_n = false;
    mem.reset();
    sb.on_block_reset();
    predictor.cancel();
    if (running != nullptr) running->cut_by_reset = true;
    running = nullptr;
    last_ended = nullptr;
    ack_pending = false;
    irq_ack = false;
    trig = false;
    interlock_from = interlock_to = 0;
    seen_strobe = false;
    active_delay = 0;
    ticks_since_reset = 0;
    run(cycles);
    rst_n = true;
    zero_watch.on_reset(cycle);
    irq_prev = false;
    busy_prev = false;
  }

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  Pulse& trigger(const PulseExpect& expect, const std::string& name) {
    goto_mid();
    if (running != nullptr) throw std::logic_error("trigger while a pulse runs");
    // The block samples cfg_i at this trigger; the AXI attributes must follow it.
    mem.set_attrs(cfg.rd_cache, cfg.rd_prot, cfg.wr_cache, cfg.wr_prot);
    Pulse& pulse = sb.on_trigger(cycle, last_strobe, cfg.start_delay, cfg.desc_addr, cfg.irq_en,
                                 cfg.adc_delay, expect);
    pulse.name = name;
    pulse.ar_before = mem.ar_total();
    pulse.desc_reads_before = mem.read_bursts_at(cfg.desc_addr);
    // Spec 8.1: an address not 128-byte aligned (or beyond AXI_AW, here 32 bits) skips the pulse.
    predictor.begin(&pulse, cfg.desc_addr % 128 != 0,
                    interlock ? interlock_rise : kudu_tb::Predictor::kNoInterlock);
    trig = true;
    trig_off_at = cycle + kTrigHighCycles;
    running = &pulse;
    busy_deadline = cycle + kBusyRiseLimit;
    return pulse;
  }

  void wait_end(Pulse& pulse, const std::function<void()>& hook = {}) {
    const uint64_t budget = (static_cast<uint64_t>(pulse.start_delay) + max_samples + 64) * div;
    run_until(
        [&] {
          if (hook) hook();
          return pulse.cut_by_reset || (pulse.ended && cycle > pulse.end_cycle + 3);
        },
        budget, "end of pulse " + std::to_string(pulse.id));
  }

  // Lets the model catch up with every pulse (the last samples complete at the next tick).
  void settle() {
    run_until([&] { return sb.all_checked(); }, 4ull * div, "model catching up");
  }

  // ---------------------------------------------------------------------------
  // Memory layout helpers
  // ---------------------------------------------------------------------------
  Buffers alloc_buffers(uint32_t words, bool across_page) {
    Buffers buffers;
    buffers.words = words;
    const uint64_t bytes = 8ull * (words + 8);
    std::uniform_int_distribution<int> before(1, 40);
    buffers.ucap = across_page ? host.alloc_across_page(bytes, 8ull * before(rng))
                               : host.alloc(bytes, 64);
    buffers.vcap = across_page ? host.alloc_across_page(bytes, 8ull * before(rng))
                               : host.alloc(bytes, 64);
    buffers.status = host.alloc(8 * Host::kStatusWords, 8 * Host::kStatusWords);
    mem.allow_writes(buffers.ucap, buffers.ucap + bytes);
    mem.allow_writes(buffers.vcap, buffers.vcap + bytes);
    mem.allow_writes(buffers.status, buffers.status + 8 * Host::kStatusWords);
    status_slots.insert(buffers.status);
    return buffers;
  }

  void prepare(const Buffers& buffers) {
    host.fill_canary(buffers.ucap, buffers.words + 8);
    host.fill_canary(buffers.vcap, buffers.words + 8);
    host.fill_canary(buffers.status, Host::kStatusWords);
  }

  Tables put_tables(const std::vector<TableEntry>& entries, bool across_page) {
    Tables tables;
    tables.entries = static_cast<uint32_t>(entries.size());
    const uint64_t bytes = 8ull * std::max<size_t>(entries.size(), 1);
    std::uniform_int_distribution<int> before(1, 60);
    auto place = [&]() {
      return across_page ? host.alloc_across_page(bytes, 8ull * before(rng)) : host.alloc(bytes, 8);
    };
    tables.sp = place();
    tables.gain = place();
    tables.ff = place();
    std::vector<Cplx> sp, gain, ff;
    for (const TableEntry& entry : entries) {
      sp.push_back(entry.sp);
      gain.push_back(entry.gain);
      ff.push_back(entry.ff);
    }
    host.write_table(tables.sp, sp);
    host.write_table(tables.gain, gain);
    host.write_table(tables.ff, ff);
    return tables;
  }

  std::vector<TableEntry> random_tables(uint32_t entries, double gain_max) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    std::vector<TableEntry> table(entries);
    for (TableEntry& entry : table) {
      entry.sp = c_data({0.5 * unit(rng), 0.5 * unit(rng)});
      entry.gain = {q_gain(gain_max * unit(rng)), q_gain(gain_max * unit(rng))};
      entry.ff = c_data({0.4 * unit(rng), 0.4 * unit(rng)});
    }
    return table;
  }

  // A random cavity and calibration set around the given one (the random cases' descriptors).
  void randomize_desc(Descriptor& desc) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    std::uniform_real_distribution<double> mag(0.7, 1.3);
    auto c_cal = [](std::complex<double> value) {
      return Cplx{clamp_bits(value.real() * std::ldexp(1.0, kDataW - 3), kDataW),
                  clamp_bits(value.imag() * std::ldexp(1.0, kDataW - 3), kDataW)};
    };
    desc.fb_en = unit(rng) > -0.6;
    desc.ff_en = unit(rng) > -0.6;
    desc.cap_en = unit(rng) > -0.8;
    desc.det_emu = unit(rng) > 0.0;
    desc.emu_ext = unit(rng) > 0.4;
    desc.pole_exact = unit(rng) > 0.0;
    desc.c = c_cal(std::polar(mag(rng), 0.5 * unit(rng)));
    desc.d = c_cal(std::polar(mag(rng), 0.5 * unit(rng)));
    desc.u0 = c_data({0.02 * unit(rng), 0.02 * unit(rng)});
    const std::complex<double> f_value =
        std::polar(1.0e-3 + 5.0e-3 * std::fabs(unit(rng)), 3.0 * unit(rng));
    desc.f = {e_fmt(f_value.real()), e_fmt(f_value.imag())};
    desc.w_half_t = e_fmt(std::ldexp(1.0, -12) + std::ldexp(1.0, -7) * std::fabs(unit(rng)));
    desc.detune_start = e_fmt(kTwoPi * 100e-6 * unit(rng));
    desc.fill_slope = slope_fmt(kTwoPi * 0.3e-6 * unit(rng));
    desc.flat_slope = slope_fmt(kTwoPi * 0.3e-6 * unit(rng));
    desc.ub = c_data({0.05 * unit(rng), 0.05 * unit(rng)});
    const uint32_t n_all = desc.n_all();
    desc.ub_start = n_all > 0 ? static_cast<uint32_t>(rng() % n_all) : 0;
    desc.ub_len = n_all > 0 ? static_cast<uint32_t>(rng() % (n_all + 1)) : 0;
  }

  uint64_t place(const Descriptor& desc) {
    const uint64_t addr = host.alloc(128, 128);
    host.place_descriptor(addr, desc, cycle);
    return addr;
  }

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  struct CfgIn {
    bool enable = true;
    bool irq_en = true;
    uint32_t desc_addr = 0;
    uint32_t start_delay = 3;
    uint32_t rd_cache = 0x3, rd_prot = 0x2, wr_cache = 0x3, wr_prot = 0x2;
    uint32_t adc_delay = 0;
  };
  enum class AdcSource { Zero, Synthetic, Cavity };
  enum class ExtSource { Zero, Walk, Dac, Const };
  struct CavityParams {
    int64_t w_half_t = 23423913;
    Cplx f;
    int64_t dw = 0;
    bool exact = true;
  };

  VerilatedContext* ctx_;
  std::unique_ptr<Vkudu_tb_top> top;
  int div;
  int max_samples;
  int burst_len;
  AxiMem mem;
  Host host;
  Scoreboard sb;
  kudu_tb::Predictor predictor;
  kudu_tb::DriveZeroWatch zero_watch;  // the interlock's force_zero in every phase
  std::mt19937 rng;          // the cases' random choices
  std::mt19937 signal_rng;   // synthetic ADC noise and the ext random walk
  std::mt19937 garbage_rng;  // what the converter pins show outside their sample's cycle
  uint64_t cycle = 0;
  uint64_t watchdog_limit = 40000000;
  uint64_t debug_from = 0, debug_to = 0;  // cycles traced line by line, for debugging

  CfgIn cfg;
  bool rst_n = false;
  bool trig = false;
  bool irq_ack = false;
  uint64_t interlock_from = 0, interlock_to = 0;
  bool interlock = false;
  uint64_t interlock_rise = 0;    // first high cycle of the present interlock_i level
  int interlock_seen_phase = -1;  // phase_o when the sequencer sees the last interlock edge
  Cplx interlock_seen_dac;        // and the DAC pins then

  // The converters: sample n's value is on adc_data_i only in the capture cycle, strobe +
  // adc_delay, and the ext pins carry sample n's value only in its dac_update_o cycle.
  AdcSource adc_source = AdcSource::Zero;
  ExtSource ext_source = ExtSource::Zero;
  bool adc_hold = false, ext_hold = false;   // hold the value for the whole sample instead
  double adc_amp = 0.4;
  int adc_noise = 64;
  Cplx ext_const;
  kudu::Emulator cavity;
  CavityParams cavity_params;
  int64_t cavity_if = 0;     // the cavity's IF sample for the coming tick
  int active_delay = 0;      // the block's active adc_delay by the specification
  uint64_t tick_cycle = 0;   // strobe cycle of the current sample
  uint64_t ticks_since_reset = 0;
  int64_t adc_value = 0;     // this sample's IF value
  Cplx ext_value;            // this sample's ext drive
  int64_t adc_pin = 0;       // what is on the pins this cycle
  Cplx ext_pin;
  Cplx walk;
  Cplx last_dac;

  uint64_t last_strobe = 0;
  bool seen_strobe = false;
  uint64_t strobes = 0;
  uint64_t trig_off_at = 0;
  Pulse* running = nullptr;
  Pulse* last_ended = nullptr;
  uint64_t busy_deadline = 0;
  bool busy_prev = false;
  bool irq_prev = false;
  bool ack_prev = false;
  bool ack_pending = false;
  uint64_t ack_at = 0;
  Cplx dac_prev;
  MonObs mon_prev;
  bool mon_prev_valid = false;
  // emu_if_o, emu_v_i_o and emu_v_q_o as seen in one cycle.
  struct EmuOut {
    int64_t if_sample = 0;
    Cplx v;
    bool operator!=(const EmuOut& other) const {
      return if_sample != other.if_sample || v != other.v;
    }
    std::string str() const {
      return "if " + std::to_string(if_sample) + " v " + std::to_string(v.re) + "," +
             std::to_string(v.im);
    }
  };
  EmuOut emu_prev;              // the value the emulator's outputs must hold
  bool emu_prev_valid = false;  // set from the first checked reset cycle on
  std::set<uint64_t> status_slots;
  std::map<uint64_t, uint64_t> last_status_b;  // status slot -> cycle of its last B
  uint64_t last_rd_err_cycle = 0, last_wr_err_cycle = 0;
  int rd_errs = 0, wr_errs = 0;

  // Rewrite accounting for the mixed-settings measurement.
  struct RewriteLog {
    uint32_t tag = 0;
    bool while_busy = false;
    bool during_fetch = false;
  };
  std::vector<RewriteLog> rewrites;

 private:
  int64_t garbage() {
    return static_cast<int64_t>(garbage_rng() & ((1u << kDataW) - 1)) - kFullScale;
  }

  int64_t synthetic_if(uint64_t tick) {
    const double angle = 0.003 * static_cast<double>(tick);
    const double in_phase = adc_amp * std::cos(angle), quadrature = adc_amp * std::sin(angle);
    const double carrier = (tick % 4 == 0)   ? in_phase
                           : (tick % 4 == 1) ? -quadrature
                           : (tick % 4 == 2) ? -in_phase
                                             : quadrature;
    const int64_t noise =
        adc_noise > 0 ? static_cast<int64_t>(signal_rng() % (2 * adc_noise + 1)) - adc_noise : 0;
    return std::max(-kFullScale, std::min(kFullScale - 1, q_data(carrier) + noise));
  }

  // The start of a sample: its converter values, and the delay the block has for it.
  void on_tick_start() {
    tick_cycle = cycle;
    if (predictor.active() && !predictor.load_decided() &&
        cycle >= predictor.pulse()->first_tick_cycle) {
      predictor.decide_load(cycle);
      if (predictor.loads()) {
        active_delay = predictor.delay();
        zero_watch.on_load(predictor.pulse()->first_tick_cycle - 1);
      }
    }
    switch (adc_source) {
      case AdcSource::Zero: adc_value = 0; break;
      case AdcSource::Synthetic: adc_value = synthetic_if(strobes); break;
      case AdcSource::Cavity: adc_value = cavity_if; break;
    }
    switch (ext_source) {
      case ExtSource::Zero: ext_value = Cplx{}; break;
      case ExtSource::Const: ext_value = ext_const; break;
      case ExtSource::Dac: ext_value = last_dac; break;
      case ExtSource::Walk: {
        const int64_t limit = 40000;
        walk.re = std::max(-limit, std::min(limit, walk.re + int64_t(signal_rng() % 2001) - 1000));
        walk.im = std::max(-limit, std::min(limit, walk.im + int64_t(signal_rng() % 2001) - 1000));
        ext_value = walk;
        break;
      }
    }
    ++ticks_since_reset;
  }

  void prepare_inputs() {
    if (trig && cycle >= trig_off_at) trig = false;
    irq_ack = ack_pending && cycle == ack_at;
    if (irq_ack) ack_pending = false;
    const bool interlock_now = cycle >= interlock_from && cycle < interlock_to;
    if (interlock_now && !interlock) {
      interlock_rise = cycle;
      predictor.on_interlock(cycle);
      zero_watch.on_interlock(cycle);
    }
    if (!interlock_now && interlock) predictor.on_interlock_fall(cycle);
    interlock = interlock_now;
    // adc_strobe_o comes from a flop: its value for this cycle is out after the last edge.
    if (rst_n && cycle > 0 && top->adc_strobe_o) on_tick_start();
    const bool capture = cycle == tick_cycle + static_cast<uint64_t>(active_delay);
    adc_pin = (capture || adc_hold) ? adc_value : garbage();
    const bool update = cycle == tick_cycle + kudu::ctrl_latency(active_delay);
    ext_pin = (update || ext_hold) ? ext_value : Cplx{garbage(), garbage()};
  }

  void on_host_writes() {
    if (rewrites.empty()) return;
    if (busy_prev) rewrites.back().while_busy = true;
    if (top->phase_o == flag::kPhFetch) rewrites.back().during_fetch = true;
  }

  void apply_inputs(const AxiSlaveOut& slave) {
    top->rst_ni = rst_n;
    top->cfg_enable_i = cfg.enable;
    top->cfg_irq_en_i = cfg.irq_en;
    top->cfg_desc_addr_i = cfg.desc_addr;
    top->cfg_start_delay_i = cfg.start_delay;
    top->cfg_rd_cache_i = cfg.rd_cache;
    top->cfg_rd_prot_i = cfg.rd_prot;
    top->cfg_wr_cache_i = cfg.wr_cache;
    top->cfg_wr_prot_i = cfg.wr_prot;
    top->cfg_adc_delay_i = cfg.adc_delay;
    top->trig_i = trig;
    top->interlock_i = interlock;
    top->irq_ack_i = irq_ack;
    const uint32_t mask = (1u << kDataW) - 1;
    top->adc_data_i = static_cast<uint32_t>(adc_pin) & mask;
    top->ext_drive_i_i = static_cast<uint32_t>(ext_pin.re) & mask;
    top->ext_drive_q_i = static_cast<uint32_t>(ext_pin.im) & mask;
    top->aw_ready_i = slave.aw_ready;
    top->w_ready_i = slave.w_ready;
    top->b_valid_i = slave.b_valid;
    top->b_id_i = slave.b_id;
    top->b_resp_i = slave.b_resp;
    top->ar_ready_i = slave.ar_ready;
    top->r_valid_i = slave.r_valid;
    top->r_id_i = slave.r_id;
    top->r_data_i = slave.r_data;
    top->r_resp_i = slave.r_resp;
    top->r_last_i = slave.r_last;
  }

  AxiMasterOut read_master() const {
    AxiMasterOut master;
    master.aw_valid = top->aw_valid_o;
    master.aw_id = top->aw_id_o;
    master.aw_addr = top->aw_addr_o;
    master.aw_len = top->aw_len_o;
    master.aw_size = top->aw_size_o;
    master.aw_burst = top->aw_burst_o;
    master.aw_lock = top->aw_lock_o;
    master.aw_cache = top->aw_cache_o;
    master.aw_prot = top->aw_prot_o;
    master.aw_qos = top->aw_qos_o;
    master.w_valid = top->w_valid_o;
    master.w_data = top->w_data_o;
    master.w_strb = top->w_strb_o;
    master.w_last = top->w_last_o;
    master.b_ready = top->b_ready_o;
    master.ar_valid = top->ar_valid_o;
    master.ar_id = top->ar_id_o;
    master.ar_addr = top->ar_addr_o;
    master.ar_len = top->ar_len_o;
    master.ar_size = top->ar_size_o;
    master.ar_burst = top->ar_burst_o;
    master.ar_lock = top->ar_lock_o;
    master.ar_cache = top->ar_cache_o;
    master.ar_prot = top->ar_prot_o;
    master.ar_qos = top->ar_qos_o;
    master.r_ready = top->r_ready_o;
    return master;
  }

  void on_axi_event(const AxiEvent& event) {
    if (predictor.active()) predictor.on_event(event);
    const bool status_slot = status_slots.count(event.addr) != 0;
    if (event.kind == AxiEvent::AwAccept && status_slot && event.len != Host::kStatusWords - 1) {
      sb.error(cycle, "status record not written as one 4-beat burst (AWLEN " +
                          std::to_string(event.len) + ", spec 5.4)");
    }
    if (event.kind == AxiEvent::BResp && status_slot) {
      last_status_b[event.addr] = cycle;
      if (running != nullptr) {
        running->status_b_cycle = cycle;
        running->status_b_seen = true;
      }
    }
    if (event.kind == AxiEvent::RBeat && event.resp != AxiMem::kRespOkay) {
      last_rd_err_cycle = cycle;
      ++rd_errs;
    }
    if (event.kind == AxiEvent::BResp && event.resp != AxiMem::kRespOkay) {
      last_wr_err_cycle = cycle;
      ++wr_errs;
    }
  }

  void monitor() {
    const bool strobe = top->adc_strobe_o;
    const bool update = top->dac_update_o;
    const Cplx dac{sext(top->dac_i_o, kDataW), sext(top->dac_q_o, kDataW)};
    const bool busy = top->busy_o;
    const bool irq = top->irq_o;
    MonObs mon;
    mon.u = {sext(top->mon_u_i_o, kDataW), sext(top->mon_u_q_o, kDataW)};
    mon.v = {sext(top->mon_v_i_o, kDataW), sext(top->mon_v_q_o, kDataW)};
    mon.index = top->mon_index_o;
    mon.phase = top->mon_phase_o;
    mon.first = top->mon_first_o;
    mon.last = top->mon_last_o;
    const bool mon_valid = top->mon_valid_o;
    if (!rst_n && cycle == 0) {
      // Before the first clock edge no reset edge has reached the flops of the simulation
      // model yet; nothing is checked in that cycle.
      dac_prev = dac;
      return;
    }
    const EmuOut emu{sext(top->emu_if_o, kDataW),
                     {sext(top->emu_v_i_o, kDataW), sext(top->emu_v_q_o, kDataW)}};
    const bool emu_valid = top->emu_v_valid_o;
    if (!rst_n) {
      // Every output the specification fixes in reset (section 3, "Outputs in reset") is reset
      // asynchronously.
      for (const std::string& fault : kudu_tb::reset_value_faults(*top)) {
        sb.error(cycle, "in reset: " + fault + " (spec 3)");
      }
      dac_prev = dac;
      mon_prev_valid = false;
      // After the release the emulator's outputs must still show the reset value, whatever the
      // reset showed, until its first update.
      emu_prev = EmuOut{};
      emu_prev_valid = true;
      return;
    }
    if (cycle >= debug_from && cycle < debug_to) {
      std::printf("DEBUG cycle %llu phase %d busy %d strobe %d update %d dac %lld,%lld trig %d "
                  "irq %d mon %d\n",
                  static_cast<unsigned long long>(cycle), top->phase_o, busy, strobe, update,
                  static_cast<long long>(dac.re), static_cast<long long>(dac.im), trig, irq,
                  mon_valid);
    }
    // Phases for the ignored triggers; the interlock's force_zero in every phase (8.1).
    predictor.on_phase(cycle, top->phase_o);
    if (cycle == interlock_from + 2) {
      interlock_seen_phase = top->phase_o;
      interlock_seen_dac = dac;
    }
    // The status and done cycles, for the sequencer timing of 8.1.
    if (running != nullptr && top->phase_o == flag::kPhStatus && running->status_cycle == 0) {
      running->status_cycle = cycle;
    }
    if (running != nullptr && top->phase_o == flag::kPhDone && running->done_cycle == 0) {
      running->done_cycle = cycle;
    }
    const std::string forced = zero_watch.check(cycle, dac);
    if (!forced.empty()) sb.error(cycle, forced, running);
    if (strobe) {
      sb.on_strobe(cycle, adc_value, sext(top->emu_if_o, kDataW), active_delay);
      last_strobe = cycle;
      seen_strobe = true;
      ++strobes;
    }
    if (update) {
      sb.on_update(cycle, dac, ext_pin);
      last_dac = dac;
      // The external cavity is driven by the DAC pins; its IF output is for the next tick.
      const int tick_phase = static_cast<int>((ticks_since_reset + 3) & 3);
      const kudu::PoleCoef coef =
          cavity_params.exact ? kudu::pole(cavity_params.w_half_t, cavity_params.dw)
                              : kudu::PoleCoef{cavity_params.w_half_t, cavity_params.dw};
      cavity.update_ab(coef, cavity_params.f, dac, Cplx{}, false, tick_phase);
      cavity_if = cavity.if_sample((tick_phase + 1) & 3);
    }
    if (emu_valid) sb.on_emu_valid(cycle, emu.v);
    // The emulator's IF sample and field hold between updates and read zero from the reset to
    // the first update (6.6); their values at an update are the model's to check.
    if (emu_prev_valid && !emu_valid && emu != emu_prev) {
      sb.error(cycle, "emulator outputs left their held value without emu_v_valid_o: held " +
                          emu_prev.str() + ", now " + emu.str() + " (spec 3, 6.6)");
    }
    emu_prev = emu;
    emu_prev_valid = true;
    if (mon_valid) sb.on_mon(cycle, mon);
    // Monitor outputs hold between valids (6.9).
    if (mon_prev_valid && !mon_valid && mon != mon_prev) {
      sb.error(cycle, "monitor outputs changed without mon_valid_o (spec 6.9)");
    }
    mon_prev = mon;
    mon_prev_valid = true;
    if (seen_strobe && cycle == last_strobe + div / 2) sb.on_mid(cycle, top->phase_o);
    // The DAC pins change only at dac_update_o, except when forced to zero.
    if (!update && dac != dac_prev && dac != Cplx{}) {
      sb.error(cycle, "DAC changed outside dac_update_o: " + std::to_string(dac_prev.re) + "," +
                          std::to_string(dac_prev.im) + " -> " + std::to_string(dac.re) + "," +
                          std::to_string(dac.im));
    }
    if (running != nullptr && (dac != dac_prev || running->dac_trace.empty())) {
      running->dac_trace.push_back({cycle, dac});
    }
    dac_prev = dac;

    // Pulse begin and end from busy_o.
    if (running != nullptr) {
      if (!running->started) {
        if (busy) {
          running->started = true;
        } else if (cycle > busy_deadline) {
          sb.error(cycle, "trigger not taken: busy_o did not rise", running);
          throw CaseFailed("trigger not taken");
        }
      } else if (!busy) {
        end_pulse(*running);
      }
    }

    // Interrupt: rises after the status response, stays until irq_ack_i.
    if (irq && !irq_prev) {
      Pulse* owner = running != nullptr ? running : last_ended;
      if (owner == nullptr || owner->irq_rose) {
        sb.error(cycle, "irq_o rose with no pulse completing");
      } else {
        owner->irq_rose = true;
        owner->irq_rise_cycle = cycle;
        if (!owner->irq_en) sb.error(cycle, "irq_o rose for a pulse with irq_en clear", owner);
      }
      ack_pending = true;
      ack_at = cycle + 2 + rng() % 18;
    }
    if (!irq && irq_prev && !ack_prev) sb.error(cycle, "irq_o fell without irq_ack_i");
    if (irq && irq_prev && ack_prev) sb.error(cycle, "irq_o still high the cycle after irq_ack_i");
    if (last_ended != nullptr && !last_ended->irq_checked_done &&
        cycle >= last_ended->end_cycle + 2) {
      check_irq(*last_ended);
    }
    ack_prev = irq_ack;
    irq_prev = irq;
    busy_prev = busy;
  }

  // The DAC after the abort's decision: zero from the third cycle after the sequencer saw
  // the cause (8.1), and zero to the end of the pulse.
  void check_drive_zero(Pulse& pulse) {
    const kudu_tb::Prediction& pred = pulse.pred;
    if (!pred.loaded || !pred.aborted || pulse.dac_trace.empty()) return;
    const uint64_t zero_at = pred.seen_cycle + kSeenToZero;
    auto value_at = [&](uint64_t when) {
      Cplx value = pulse.dac_trace.front().second;
      for (const auto& change : pulse.dac_trace) {
        if (change.first > when) break;
        value = change.second;
      }
      return value;
    };
    if (value_at(zero_at) != Cplx{}) {
      sb.error(zero_at, "DAC " + std::to_string(value_at(zero_at).re) + "," +
                            std::to_string(value_at(zero_at).im) + " three cycles after the " +
                            pred.cause + " abort was seen (cycle " +
                            std::to_string(pred.seen_cycle) + "), expected zero (spec 8.1)",
               &pulse);
    }
    for (const auto& change : pulse.dac_trace) {
      if (change.first > zero_at && change.first < pulse.end_cycle && change.second != Cplx{}) {
        sb.error(change.first, "DAC nonzero after the abort", &pulse);
        break;
      }
    }
    // First cycle at zero after a nonzero drive before the abort took effect.
    if (value_at(pred.seen_cycle) != Cplx{} || value_at(pred.seen_cycle + 2) != Cplx{}) {
      for (const auto& change : pulse.dac_trace) {
        if (change.first > pred.seen_cycle && change.second == Cplx{}) {
          pulse.zero_cycles_after_abort = static_cast<int>(change.first - pred.event_cycle);
          break;
        }
      }
    }
  }

  // Sequencer timing (8.1): status is left in cycle h + 3, h the status write's B handshake,
  // or in the cycle after it began when no write was made; done lasts one cycle.
  void check_done_cycle(Pulse& pulse) {
    if (pulse.done_cycle == 0 || pulse.status_cycle == 0 || pulse.done_cycle < pulse.status_cycle) {
      sb.error(cycle, "phase_o did not pass through status into done (spec 8.1)", &pulse);
      return;
    }
    if (pulse.status_b_seen) {
      const uint64_t want = pulse.status_b_cycle + kudu_tb::kStatusBToDone;
      if (pulse.done_cycle != want) {
        sb.error(cycle, "done at cycle " + std::to_string(pulse.done_cycle) +
                            ", expected the status write's B handshake (cycle " +
                            std::to_string(pulse.status_b_cycle) + ") + 3 = " +
                            std::to_string(want) + " (spec 8.1)", &pulse);
      }
    } else if (pulse.done_cycle != pulse.status_cycle + 1) {
      sb.error(cycle, "status from cycle " + std::to_string(pulse.status_cycle) + " to done at " +
                          std::to_string(pulse.done_cycle) +
                          " with no status write: expected done in the next cycle (spec 8.1)",
               &pulse);
    }
    if (cycle != pulse.done_cycle + 1) {
      sb.error(cycle, "busy_o fell " + std::to_string(cycle - pulse.done_cycle) +
                          " cycles after done, expected idle in the next cycle (spec 8.1)",
               &pulse);
    }
  }

  void end_pulse(Pulse& pulse) {
    const StatusOut status = status_now();
    pulse.pred = predictor.finish();
    predictor.cancel();
    running = nullptr;
    last_ended = &pulse;
    check_done_cycle(pulse);
    check_drive_zero(pulse);
    sb.on_pulse_end(pulse, cycle, status, mem.ar_total(), mem.read_bursts_at(pulse.desc_addr));
  }

  void check_irq(Pulse& pulse) {
    pulse.irq_checked_done = true;
    if (!pulse.irq_en) {
      if (pulse.irq_rose) sb.error(cycle, "irq_o rose with irq_en clear", &pulse);
      return;
    }
    if (!pulse.irq_rose) {
      sb.error(cycle, "irq_o did not rise at the end of the pulse", &pulse);
      return;
    }
    const bool status_write = pulse.status.written || pulse.status.wr_err;
    if (status_write && pulse.status_b_seen) {
      if (pulse.irq_rise_cycle <= pulse.status_b_cycle) {
        sb.error(cycle, "irq_o rose before the status write's response", &pulse);
      } else if (pulse.irq_rise_cycle - pulse.status_b_cycle > kIrqAfterStatusLimit) {
        sb.error(cycle, "irq_o rose " +
                            std::to_string(pulse.irq_rise_cycle - pulse.status_b_cycle) +
                            " cycles after the status response", &pulse);
      }
    }
  }
};

// ---------------------------------------------------------------------------
// Table 2 of "Superconducting cavity driving with FPGA controller": feed-forward and
// set-point for filling and flattop from the descriptor's cavity parameters, detuning by the
// broken line of section 6.5.
// ---------------------------------------------------------------------------
std::vector<TableEntry> analytic_tables(const Descriptor& desc, double field, double phase0,
                                        std::complex<double> gain) {
  const double w_half = desc.w_half_t * std::ldexp(1.0, -34);
  const std::complex<double> f_coef(desc.f.re * std::ldexp(1.0, -34),
                                    desc.f.im * std::ldexp(1.0, -34));
  double detune = desc.detune_start * std::ldexp(1.0, -34);
  double phase = phase0;
  double flat_phase = phase0;
  const std::complex<double> imag_unit(0.0, 1.0);
  std::vector<TableEntry> table(desc.n_tab());
  for (uint32_t index = 0; index < desc.n_tab(); ++index) {
    const bool fill = index < desc.fill_len;
    if (index > 0) detune += (fill ? desc.fill_slope : desc.flat_slope) * std::ldexp(1.0, -46);
    phase += detune;
    std::complex<double> ff, sp;
    if (fill) {
      const double drive = 2.0 * field * w_half;  // U = 2 V omega_half T
      ff = drive * std::exp(imag_unit * phase) / f_coef;
      sp = 2.0 * field * (1.0 - std::exp(-w_half * (index + 1))) * std::exp(imag_unit * phase);
    } else {
      if (index == desc.fill_len) flat_phase = phase;
      const std::complex<double> target = std::polar(field, flat_phase);
      ff = target * (w_half - imag_unit * detune) / f_coef;
      sp = target;
    }
    table[index].sp = c_data(sp);
    table[index].ff = c_data(ff);
    table[index].gain = {q_gain(gain.real()), q_gain(gain.imag())};
  }
  return table;
}

PulseExpect expect_flags(std::initializer_list<uint32_t> allowed) {
  PulseExpect expect;
  expect.allowed = allowed;
  return expect;
}

// ---------------------------------------------------------------------------
// The case interpreter
// ---------------------------------------------------------------------------
class CaseRunner {
 public:
  explicit CaseRunner(Bench& bench) : bench_(bench) {}

  void run(const std::vector<Command>& commands) {
    for (const Command& command : commands) run_command(command);
    // A key set as a default that no command read is a typo.
    for (const auto& entry : set_where_) {
      if (used_any_.count(entry.first) == 0) {
        throw CaseFailed(entry.second + ": set key '" + entry.first + "' is read by no command");
      }
    }
  }

  void run_command(const Command& command) {
    {
      if (command.name == "set") {
        for (const auto& entry : command.args) {
          defaults_[entry.first] = entry.second;
          set_where_[entry.first] = command.where;
        }
      } else if (command.name == "require") {
        Args args({}, command);
        const int64_t want = args.integer("sample_div", bench_.div);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
        if (want != bench_.div) {
          throw CaseFailed(command.where + ": the case needs SAMPLE_DIV " + std::to_string(want) +
                           ", this build has " + std::to_string(bench_.div));
        }
      } else if (command.name == "pulse") {
        Args args(defaults_, command);
        run_pulse(args);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "enable_clear") {
        Args args({}, command);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
        enable_clear();
      } else if (command.name == "idle_interlock") {
        Args args({}, command);
        idle_interlock(args);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "rewrites") {
        Args args(defaults_, command);
        rewrites(args);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "back_to_back") {
        Args args(defaults_, command);
        back_to_back(args);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "read_stall_lengths") {
        Args args(defaults_, command);
        stall_lengths(args, "r");
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "write_stall_lengths") {
        Args args(defaults_, command);
        stall_lengths(args, args.str("channel", "w"));
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "read_stall_phases") {
        Args args(defaults_, command);
        read_stall_phases(args);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "write_stall_phases") {
        Args args(defaults_, command);
        write_stall_phases(args);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
      } else if (command.name == "report_delays") {
        Args args({}, command);
        args.check_used();
        used_any_.insert(args.used().begin(), args.used().end());
        report_delays();
      } else {
        throw CaseFailed(command.where + ": unknown command '" + command.name + "'");
      }
    }
  }

  // One pulse line (or repeat= of them); returns the last pulse run.
  Pulse* run_pulse(Args& args) {
    const int repeat = static_cast<int>(args.integer("repeat", 1));
    Pulse* pulse = nullptr;
    for (int count = 0; count < repeat; ++count) pulse = run_one(args);
    return pulse;
  }

 private:
  Descriptor build_desc(Args& args, uint32_t fill, uint32_t flat, uint32_t decay) {
    Descriptor desc;
    desc.tag = bench_.host.new_tag();
    desc.fill_len = fill;
    desc.flat_len = flat;
    desc.decay_len = decay;
    desc.fb_en = args.flag("fb", true);
    desc.ff_en = args.flag("ff", true);
    desc.cap_en = args.flag("cap", true);
    const std::string src = args.str("src", "emu");
    if (src != "emu" && src != "adc") throw CaseFailed(args.where() + ": src is emu or adc");
    desc.det_emu = src == "emu";
    const std::string drive = args.str("drive", "int");
    if (drive != "int" && drive != "ext") throw CaseFailed(args.where() + ": drive is int or ext");
    desc.emu_ext = drive == "ext";
    const std::string pole = args.str("pole", "first");
    if (pole != "first" && pole != "exact") {
      throw CaseFailed(args.where() + ": pole is first or exact");
    }
    desc.pole_exact = pole == "exact";
    const double f_half_hz = args.real("f_half_hz", 217.0);
    desc.w_half_t = args.fixed("w_half_t", 34, 32, e_fmt(kTwoPi * f_half_hz * kSampleT));
    desc.f = args.cplx("f", 34, 32, Cplx{e_fmt(4.0e-3 * std::cos(0.2)), e_fmt(4.0e-3 * std::sin(0.2))});
    desc.detune_start = e_fmt(kTwoPi * args.real("detune_hz", 30.0) * kSampleT);
    desc.fill_slope = slope_fmt(kTwoPi * args.real("fill_slope_hz", 0.05) * kSampleT);
    desc.flat_slope = slope_fmt(kTwoPi * args.real("flat_slope_hz", -0.02) * kSampleT);
    desc.c = args.cplx("c", kDataW - 3, kDataW, Cplx{1 << (kDataW - 3), 0});
    desc.d = args.cplx("d", kDataW - 3, kDataW, Cplx{1 << (kDataW - 3), 0});
    desc.u0 = args.cplx("u0", kDataW - 1, kDataW, Cplx{});
    desc.ub = args.cplx("ub", kDataW - 1, kDataW, c_data({0.02, -0.01}));
    const std::string ub_start = args.str("ub_start", "auto");
    const std::string ub_len = args.str("ub_len", "auto");
    desc.ub_start = ub_start == "auto" ? fill + flat / 4 : static_cast<uint32_t>(args.integer("ub_start", 0));
    desc.ub_len = ub_len == "auto" ? flat / 2 : static_cast<uint32_t>(args.integer("ub_len", 0));
    return desc;
  }

  void apply_sources(Args& args) {
    const std::string adc = args.str("adc", "zero");
    if (adc == "zero") {
      bench_.adc_source = Bench::AdcSource::Zero;
    } else if (adc == "synthetic") {
      bench_.adc_source = Bench::AdcSource::Synthetic;
    } else if (adc == "cavity") {
      bench_.adc_source = Bench::AdcSource::Cavity;
    } else {
      throw CaseFailed(args.where() + ": adc is zero, synthetic or cavity");
    }
    bench_.adc_hold = args.flag("adc_hold", false);
    bench_.adc_amp = args.real("adc_amp", 0.4);
    bench_.adc_noise = static_cast<int>(args.integer("adc_noise", 64));
    const std::string ext = args.str("ext", "zero");
    if (ext == "zero") {
      bench_.ext_source = Bench::ExtSource::Zero;
    } else if (ext == "walk") {
      bench_.ext_source = Bench::ExtSource::Walk;
    } else if (ext == "dac") {
      bench_.ext_source = Bench::ExtSource::Dac;
    } else if (ext == "const") {
      bench_.ext_source = Bench::ExtSource::Const;
    } else {
      throw CaseFailed(args.where() + ": ext is zero, walk, dac or const");
    }
    bench_.ext_const = args.cplx("ext_value", kDataW - 1, kDataW, Cplx{});
    bench_.ext_hold = args.flag("ext_hold", false);
    Bench::CavityParams& cavity = bench_.cavity_params;
    cavity.w_half_t = e_fmt(kTwoPi * args.real("cavity_f_half_hz", 217.0) * kSampleT);
    cavity.f = args.cplx("cavity_f", 34, 32, Cplx{e_fmt(4.0e-3), 0});
    cavity.dw = e_fmt(kTwoPi * args.real("cavity_detune_hz", 0.0) * kSampleT);
    const std::string pole = args.str("cavity_pole", "exact");
    if (pole != "first" && pole != "exact") {
      throw CaseFailed(args.where() + ": cavity_pole is first or exact");
    }
    cavity.exact = pole == "exact";
  }

  PulseExpect build_expect(Args& args) {
    PulseExpect expect;
    const std::string text = args.str("expect", "done");
    expect.allowed.clear();
    if (text != "any") {
      size_t start = 0;
      while (start <= text.size()) {
        const size_t end = std::min(text.find('|', start), text.size());
        uint32_t flags = 0;
        if (!kudu_tb::parse_flag_names(text.substr(start, end - start), &flags)) {
          throw CaseFailed(args.where() + ": expect=" + text + " names an unknown flag");
        }
        expect.allowed.push_back(flags);
        start = end + 1;
      }
    }
    expect.abort_index = static_cast<int>(args.integer("expect_abort", -1));
    expect.written = static_cast<int>(args.integer("expect_written", -1));
    expect.no_reads = args.flag("no_reads", false);
    expect.desc_reads = static_cast<int>(args.integer("desc_reads", -1));
    expect.sat = static_cast<int>(args.integer("expect_sat", -1));
    expect.emu_state_sat = static_cast<int>(args.integer("expect_emu_state_sat", -1));
    expect.emu_out_sat = static_cast<int>(args.integer("expect_emu_out_sat", -1));
    if (args.has("expect_cap_slack")) {
      expect.check_cap_slack = true;
      expect.cap_slack = args.integer("expect_cap_slack", 0);
    }
    return expect;
  }

  // A timed action of a pulse line.
  struct Action {
    uint64_t at = 0;
    std::function<void()> act;
    bool done = false;
  };

  Pulse* run_one(Args& args) {
    Bench& bench = bench_;
    const std::string name = args.str("name", "");
    const uint32_t fill = static_cast<uint32_t>(args.integer("fill", 8));
    const uint32_t flat = static_cast<uint32_t>(args.integer("flat", 40));
    const uint32_t decay = static_cast<uint32_t>(args.integer("decay", 8));
    const bool across = args.flag("across_page", true);
    const uint32_t n_all = fill + flat + decay;
    // Buffers as big as the pulse, but never more than the memory model holds.
    const uint32_t buffer_words = std::min<uint32_t>(n_all, 8192);
    Buffers buffers = bench.alloc_buffers(std::max<uint32_t>(buffer_words, 1), across);
    Descriptor desc = build_desc(args, fill, flat, decay);
    if (args.flag("random_desc", false)) bench.randomize_desc(desc);

    const std::string kind = args.str("tables", "analytic");
    const uint32_t n_tab = std::min<uint32_t>(fill + flat, 8192);
    std::vector<TableEntry> entries;
    if (kind == "analytic") {
      Descriptor shape = desc;
      shape.fill_len = std::min(fill, n_tab);
      shape.flat_len = n_tab - shape.fill_len;
      entries = analytic_tables(shape, args.real("field", 0.5), args.real("phase", 0.0),
                                args.cplx_real("gain", {100.0, 0.0}));
    } else if (kind == "random") {
      entries = bench.random_tables(n_tab, args.real("gain_max", 2.0));
    } else if (kind == "const") {
      TableEntry entry;
      entry.sp = args.cplx("sp", kDataW - 1, kDataW, Cplx{});
      entry.gain = args.cplx("gain", kDataW - 9, kDataW, Cplx{});
      entry.ff = args.cplx("ff", kDataW - 1, kDataW, Cplx{});
      entries.assign(n_tab, entry);
    } else if (kind == "none") {
      entries.assign(n_tab, TableEntry{});
    } else {
      throw CaseFailed(args.where() + ": tables is analytic, random, const or none");
    }
    const Tables tables = bench.put_tables(entries, across);
    desc.sp_base = static_cast<uint32_t>(tables.sp + args.integer("sp_offset", 0));
    desc.gain_base = static_cast<uint32_t>(tables.gain + args.integer("gain_offset", 0));
    desc.ff_base = static_cast<uint32_t>(tables.ff + args.integer("ff_offset", 0));
    desc.ucap_base = static_cast<uint32_t>(args.integer("ucap_base", static_cast<int64_t>(buffers.ucap)));
    desc.vcap_base = static_cast<uint32_t>(args.integer("vcap_base", static_cast<int64_t>(buffers.vcap)));
    desc.status_base = static_cast<uint32_t>(buffers.status + args.integer("status_offset", 0));
    const uint64_t desc_addr = bench.place(desc);

    bench.cfg.start_delay = static_cast<uint32_t>(args.integer("start_delay", 3));
    bench.cfg.adc_delay = static_cast<uint32_t>(args.integer("adc_delay", 0));
    bench.cfg.irq_en = args.flag("irq", true);
    bench.cfg.rd_cache = static_cast<uint32_t>(args.integer("rd_cache", 3));
    bench.cfg.rd_prot = static_cast<uint32_t>(args.integer("rd_prot", 2));
    bench.cfg.wr_cache = static_cast<uint32_t>(args.integer("wr_cache", 3));
    bench.cfg.wr_prot = static_cast<uint32_t>(args.integer("wr_prot", 2));
    bench.cfg.desc_addr = static_cast<uint32_t>(desc_addr + args.integer("desc_offset", 0));
    apply_sources(args);
    PulseExpect expect = build_expect(args);

    // Faults placed before the trigger.
    const kudu_tb::AxiTiming saved_timing = bench.mem.timing();
    if (args.has("r_latency")) {
      const auto range = split_colon(args.str("r_latency", ""), args.where());
      bench.mem.timing().r_latency_min = std::stoi(range.first);
      bench.mem.timing().r_latency_max = std::stoi(range.second);
    }
    if (args.has("b_latency")) {
      const auto range = split_colon(args.str("b_latency", ""), args.where());
      bench.mem.timing().b_latency_min = std::stoi(range.first);
      bench.mem.timing().b_latency_max = std::stoi(range.second);
    }
    // AWREADY and WREADY probability per cycle; 1 makes the write channels' timing exact.
    bench.mem.timing().aw_ready_prob = args.real("aw_ready", bench.mem.timing().aw_ready_prob);
    bench.mem.timing().w_ready_prob = args.real("w_ready", bench.mem.timing().w_ready_prob);
    auto table_addr = [&](const std::string& stream, uint64_t word) {
      if (stream == "sp") return desc.sp_base + 8 * word;
      if (stream == "gain") return desc.gain_base + 8 * word;
      if (stream == "ff") return desc.ff_base + 8 * word;
      throw CaseFailed(args.where() + ": table stream is sp, gain or ff");
    };
    if (args.has("rd_err")) {
      const auto spec = split_colon(args.str("rd_err", ""), args.where());
      const uint64_t addr = table_addr(spec.first, std::stoull(spec.second));
      bench.mem.add_read_error(addr, addr + 8);
    }
    if (args.has("desc_rd_err")) {
      const uint64_t addr = desc_addr + 8 * args.integer("desc_rd_err", 0);
      bench.mem.add_read_error(addr, addr + 8);
    }
    if (args.has("desc_xor")) {
      const auto spec = split_colon(args.str("desc_xor", ""), args.where());
      bench.mem.add_read_xor(desc_addr + 8 * std::stoull(spec.first), std::stoull(spec.second, nullptr, 0));
    }
    if (args.has("wr_err")) {
      const auto spec = split_colon(args.str("wr_err", ""), args.where());
      const uint64_t base = spec.first == "u" ? desc.ucap_base : desc.vcap_base;
      if (spec.first != "u" && spec.first != "v") throw CaseFailed(args.where() + ": wr_err=u|v:<word>");
      const uint64_t addr = base + 8 * std::stoull(spec.second);
      bench.mem.add_write_error(addr, addr + 8);
      expect.write_error_ranges.push_back({base, base + 8ull * (buffers.words + 8)});
    }
    if (args.flag("status_wr_err", false)) {
      bench.mem.add_write_error(buffers.status, buffers.status + 8 * Host::kStatusWords);
    }
    const std::string watch = args.str("watch_zero", "");
    const std::string report = args.str("report", "");
    const std::string stall_r = args.str("stall_r", "");
    const std::string stall_w = args.str("stall_w", "");
    const std::string stall_b = args.str("stall_b", "");
    const std::string stall_aw = args.str("stall_aw", "");
    const std::vector<std::string> stall_wready = args.list("stall_wready");
    const std::string hold_entry = args.str("hold_entry", "");
    const std::string interlock = args.str("interlock", "");
    const std::vector<std::string> ignore_trigs = args.list("ignore_trig");
    const std::string reset = args.str("reset", "");

    bench.prepare(buffers);
    // interlock=<from>:<length>: from "t-<n>" the level rises n cycles before the trigger and is
    // held across it; a length "end+<d>" releases it d after the pulse ended, between pulses.
    std::pair<std::string, std::string> interlock_spec;
    bool interlock_before_trigger = false, interlock_until_end = false;
    uint64_t interlock_after_end = 0;
    if (!interlock.empty()) {
      interlock_spec = split_colon(interlock, args.where());
      interlock_before_trigger = interlock_spec.first.rfind("t-", 0) == 0;
      interlock_until_end = interlock_spec.second.rfind("end+", 0) == 0;
      if (interlock_until_end) {
        interlock_after_end =
            parse_duration(interlock_spec.second.substr(4), bench.div, args.where());
      }
    }
    if (interlock_before_trigger) {
      const uint64_t lead = parse_duration(interlock_spec.first.substr(2), bench.div, args.where());
      if (lead == 0 || lead >= static_cast<uint64_t>(bench.div / 2)) {
        throw CaseFailed(args.where() + ": interlock=t-<n> needs 0 < n < SAMPLE_DIV / 2");
      }
      bench.run_to_before_mid(lead);
      bench.interlock_from = bench.cycle;
      bench.interlock_to = kForever;
    }
    Pulse& pulse = bench.trigger(expect, name);

    // Timed actions, from the trigger and the first tick of this pulse.
    std::vector<Action> actions;
    if (!stall_r.empty() || !stall_w.empty() || !stall_b.empty()) {
      for (const auto& stall : {std::make_pair('r', stall_r), std::make_pair('w', stall_w),
                                std::make_pair('b', stall_b)}) {
        if (stall.second.empty()) continue;
        const auto spec = split_colon(stall.second, args.where());
        const uint64_t from = parse_when(spec.first, pulse, bench.div, args.where());
        const uint64_t length = parse_duration(spec.second, bench.div, args.where());
        if (stall.first == 'r') bench.mem.stall_r(from, length);
        if (stall.first == 'w') bench.mem.stall_w(from, length);
        if (stall.first == 'b') bench.mem.stall_b(from, length);
      }
    }
    for (const std::string& window : stall_wready) {
      // WREADY alone held: AW is accepted, W beats wait in the master's W stage.
      const auto spec = split_colon(window, args.where());
      bench.mem.stall_wready(parse_when(spec.first, pulse, bench.div, args.where()),
                             parse_duration(spec.second, bench.div, args.where()));
    }
    if (!stall_aw.empty()) {
      // AWREADY alone held: W is ready, but no W beat goes out before its AW (9).
      const auto spec = split_colon(stall_aw, args.where());
      bench.mem.stall_aw(parse_when(spec.first, pulse, bench.div, args.where()),
                         parse_duration(spec.second, bench.div, args.where()));
    }
    if (!hold_entry.empty()) {
      const auto spec = split_colon(hold_entry, args.where());
      const uint64_t entry = std::stoull(spec.first);
      const uint64_t until = parse_when(spec.second, pulse, bench.div, args.where());
      std::vector<uint64_t> addrs;
      if (desc.fb_en) {
        addrs.push_back(desc.sp_base + 8 * entry);
        addrs.push_back(desc.gain_base + 8 * entry);
      }
      if (desc.ff_en) addrs.push_back(desc.ff_base + 8 * entry);
      bench.mem.hold_last_of(addrs, until);
    }
    if (!interlock.empty()) {
      if (!interlock_before_trigger) {
        bench.interlock_from = parse_when(interlock_spec.first, pulse, bench.div, args.where());
      }
      bench.interlock_to =
          interlock_until_end
              ? kForever
              : bench.interlock_from + parse_duration(interlock_spec.second, bench.div, args.where());
      if (interlock_before_trigger && bench.interlock_to <= pulse.trig_cycle) {
        throw CaseFailed(args.where() + ": an interlock from t-<n> must last past the trigger");
      }
    }
    // A trigger the pulse must ignore; the predictor counts it by the phase its edge meets.
    auto raise_ignored = [&bench, &pulse]() {
      if (!bench.top->busy_o) {
        bench.sb.case_error(bench.cycle, "ignored trigger wanted but the block is idle", &pulse);
        return;
      }
      bench.trig = true;
      bench.trig_off_at = bench.cycle + kTrigHighCycles;
      bench.predictor.on_trigger_pin(bench.cycle);
    };
    // Triggers after the record is frozen are placed from the phases phase_o shows:
    // "status+<n>" n cycles after status begins; "done" with its edge seen in the done cycle.
    struct LateTrig {
      std::string what;
      bool done_cycle = false;
      uint64_t after = 0;
      uint64_t pin = 0;  // trig_i first high
      bool fired = false;
    };
    std::vector<LateTrig> late_trigs;
    uint64_t status_entered = 0, done_at = 0;
    for (const std::string& when : ignore_trigs) {
      if (when == "done" || when.rfind("status+", 0) == 0) {
        LateTrig late;
        late.what = when;
        late.done_cycle = when == "done";
        if (!late.done_cycle) late.after = parse_duration(when.substr(7), bench.div, args.where());
        late_trigs.push_back(late);
        continue;
      }
      const uint64_t at = parse_when(when, pulse, bench.div, args.where());
      actions.push_back({at, raise_ignored});
    }
    bool reset_done = false;
    std::string reset_in_drain;
    int reset_cycles = 0;
    if (!reset.empty()) {
      const auto spec = split_colon(reset, args.where());
      reset_cycles = static_cast<int>(parse_duration(spec.second, bench.div, args.where()));
      if (spec.first == "drain") {
        reset_in_drain = spec.first;
      } else {
        const uint64_t at = parse_when(spec.first, pulse, bench.div, args.where());
        actions.push_back({at, [&bench, &reset_done, reset_cycles]() {
                             bench.reset_block(reset_cycles);
                             reset_done = true;
                           }});
      }
    }
    std::sort(actions.begin(), actions.end(),
              [](const Action& left, const Action& right) { return left.at < right.at; });
    bench.wait_end(pulse, [&]() {
      for (Action& action : actions) {
        if (!action.done && bench.cycle >= action.at && !reset_done) {
          action.done = true;
          action.act();
        }
      }
      if (!reset_in_drain.empty() && !reset_done &&
          (bench.top->phase_o == flag::kPhDrain || bench.top->phase_o == flag::kPhStatus)) {
        bench.reset_block(reset_cycles);
        reset_done = true;
      }
      if (late_trigs.empty() || reset_done) return;
      if (bench.top->phase_o == flag::kPhStatus && status_entered == 0) {
        status_entered = bench.cycle;
      }
      if (bench.top->phase_o == flag::kPhDone) done_at = bench.cycle;
      const int64_t sync = kudu::trigger_seen_cycle(0);
      for (LateTrig& late : late_trigs) {
        if (late.fired) continue;
        uint64_t at = 0;
        if (late.done_cycle) {
          // Done is one cycle, h + 3 after the status write's B handshake h (8.1): the edge is
          // placed there from the predictor's expected done cycle.
          uint64_t done_cycle = 0;
          if (!bench.predictor.expected_done(&done_cycle)) continue;
          at = done_cycle - static_cast<uint64_t>(sync);
        } else {
          if (status_entered == 0) continue;
          at = status_entered + late.after;
        }
        if (bench.cycle < at) continue;
        late.fired = true;
        if (bench.cycle > at) {
          bench.sb.case_error(bench.cycle, "ignore_trig=" + late.what + " could not be placed",
                              &pulse);
          continue;
        }
        late.pin = bench.cycle;
        raise_ignored();
      }
    });
    // The case's intent: each late trigger's edge met the phase it names.
    for (const LateTrig& late : late_trigs) {
      if (late.pin == 0) {
        if (!late.fired) {
          bench.sb.case_error(bench.cycle, "ignore_trig=" + late.what + " never placed", &pulse);
        }
        continue;
      }
      const uint64_t seen = static_cast<uint64_t>(kudu::trigger_seen_cycle(
          static_cast<int64_t>(late.pin)));
      const bool in_done = seen == done_at;
      const bool in_status = status_entered != 0 && seen >= status_entered && seen < done_at;
      std::printf("INFO pulse %d (%s): trigger %s: trig_i high at cycle %llu, edge seen %llu; status "
                  "%llu to %llu, done %llu\n",
                  pulse.id, name.c_str(), late.what.c_str(),
                  static_cast<unsigned long long>(late.pin), static_cast<unsigned long long>(seen),
                  static_cast<unsigned long long>(status_entered),
                  static_cast<unsigned long long>(done_at - 1),
                  static_cast<unsigned long long>(done_at));
      if (late.done_cycle ? !in_done : !in_status) {
        bench.sb.case_error(bench.cycle, "ignore_trig=" + late.what + ": the edge missed that phase",
                            &pulse);
      }
    }
    if (reset_done) {
      // The block idles with drive zero.
      bench.run(3ull * bench.div);
      if (bench.top->busy_o || bench.top->phase_o != flag::kPhIdle || bench.top->irq_o ||
          bench.top->dac_i_o != 0 || bench.top->dac_q_o != 0 || bench.top->mon_valid_o) {
        bench.sb.error(bench.cycle, "block not idle with drive zero after reset");
      }
    } else if (!reset.empty()) {
      bench.sb.case_error(bench.cycle, "the reset point was not reached", &pulse);
    }
    if (interlock_until_end && !reset_done) {
      // Released a while after the pulse ended, between pulses.
      bench.interlock_to = pulse.end_cycle + interlock_after_end;
      if (bench.interlock_to <= bench.cycle) {
        bench.sb.case_error(bench.cycle, "interlock=...:end+<d>: the release is already past",
                            &pulse);
      }
    }
    bench.settle();
    if (!interlock.empty() && bench.interlock_to != kForever && bench.interlock_to + 3 > bench.cycle) {
      // A level that outlasts the pulse: its release is seen before the next command.
      bench.run(bench.interlock_to + 3 - bench.cycle);
    }
    if (!interlock.empty()) {
      if (bench.cycle <= bench.interlock_from + 2) {
        bench.sb.case_error(bench.cycle, "the interlock time was not reached", &pulse);
      } else {
        std::printf("INFO pulse %d (%s): interlock_i high at cycle %llu, seen in phase %d with "
                    "the DAC at %lld,%lld\n",
                    pulse.id, name.c_str(), static_cast<unsigned long long>(bench.interlock_from),
                    bench.interlock_seen_phase, static_cast<long long>(bench.interlock_seen_dac.re),
                    static_cast<long long>(bench.interlock_seen_dac.im));
      }
    }
    bench.interlock_from = bench.interlock_to = 0;
    bench.mem.clear_faults();
    bench.mem.timing() = saved_timing;

    if (!watch.empty()) {
      if (!pulse.pred.aborted || !pulse.pred.loaded || pulse.zero_cycles_after_abort < 0) {
        bench.sb.case_error(bench.cycle, "watch_zero: no abort with drive to watch", &pulse);
      } else {
        std::printf("MEASURED %s_to_zero_cycles=%d (abort seen %llu cycles after the event, DAC "
                    "zero 3 cycles later: spec 8.1; interlock limit 4 after the synchronizer)\n",
                    watch.c_str(), pulse.zero_cycles_after_abort,
                    static_cast<unsigned long long>(pulse.pred.seen_cycle - pulse.pred.event_cycle));
      }
    }
    if (report == "flattop_end" && pulse.snap_taken && pulse.pred.loaded && fill + flat > 0) {
      const Cplx v_end = kudu::unpack_cplx(pulse.vcap[fill + flat - 1], kDataW);
      std::printf("INFO pulse %d (%s): |v| at the end of flattop %.4f, set-point %.4f\n", pulse.id,
                  name.c_str(),
                  std::abs(std::complex<double>(v_end.re, v_end.im)) / double(kFullScale),
                  args.real("field", 0.5));
    }
    if (expect.check_cap_slack) {
      std::printf("INFO pulse %d (%s): least capture slack %lld cycles (the free that made room "
                  "for a push to that push; negative: after the push that overflowed)\n",
                  pulse.id, name.c_str(), static_cast<long long>(pulse.pred.cap_slack));
    }
    if (expect.sat > 0) {
      std::printf("MEASURED sat_count %s %u of %u drive samples, %d at full scale\n", name.c_str(),
                  pulse.status.rec.sat_count, fill + flat, pulse.full_scale_samples);
    }
    if (expect.emu_state_sat >= 0 || expect.emu_out_sat >= 0) {
      std::printf("MEASURED emu_sat %s: emu_sat_count=%u emu_state_sat=%d emu_out_sat=%d "
                  "(model: checked against it)\n",
                  name.c_str(), pulse.status.rec.emu_sat_count,
                  (pulse.status.rec.flags & flag::kFlagEmuStateSat) != 0,
                  (pulse.status.rec.flags & flag::kFlagEmuOutSat) != 0);
    }
    return &pulse;
  }

  // A trigger with enable clear is dropped: nothing starts.
  void enable_clear() {
    Bench& bench = bench_;
    bench.cfg.enable = false;
    bench.goto_mid();
    const uint64_t reads = bench.mem.ar_total();
    const uint32_t count = bench.top->status_pulse_count_o;
    bench.trig = true;
    bench.trig_off_at = bench.cycle + kTrigHighCycles;
    bench.run(3ull * bench.div);
    if (bench.top->busy_o || bench.mem.ar_total() != reads ||
        bench.top->status_pulse_count_o != count) {
      bench.sb.error(bench.cycle, "a trigger with enable clear started something (spec 8.1)");
    }
    bench.cfg.enable = true;
  }

  // interlock_i raised in idle between pulses (8.1): no pulse starts, no flag, status_o keeps
  // the last record, the drive stays zero (the zero watch), and force_zero holds until the next
  // pulse's active-set load, which releases it: the next pulse line runs normally.
  void idle_interlock(Args& args) {
    Bench& bench = bench_;
    const uint64_t length = parse_duration(args.str("duration", "20c"), bench.div, args.where());
    const uint64_t after = parse_duration(args.str("after", "2s"), bench.div, args.where());
    bench.goto_mid();
    if (bench.running != nullptr || bench.top->busy_o) {
      throw CaseFailed(args.where() + ": idle_interlock while a pulse runs");
    }
    const uint64_t reads = bench.mem.ar_total(), writes = bench.mem.aw_total();
    const StatusOut before = bench.status_now();
    const uint64_t checked = bench.zero_watch.checked_cycles();
    bench.interlock_from = bench.cycle;
    bench.interlock_to = bench.cycle + length;
    bool busy = false;
    const uint64_t stop = bench.cycle + length + after;
    while (bench.cycle < stop) {
      bench.step();
      busy = busy || bench.top->busy_o;
    }
    bench.interlock_from = bench.interlock_to = 0;
    const StatusOut now = bench.status_now();
    std::printf("INFO idle interlock for %llu cycles: interlock_i high at cycle %llu, seen in phase "
                "%d\n",
                static_cast<unsigned long long>(length),
                static_cast<unsigned long long>(stop - length - after), bench.interlock_seen_phase);
    if (busy || bench.mem.ar_total() != reads || bench.mem.aw_total() != writes) {
      bench.sb.error(bench.cycle, "interlock in idle started bus traffic or a pulse (spec 8.1)");
    }
    if (now.rec != before.rec || now.written != before.written || now.wr_err != before.wr_err) {
      bench.sb.error(bench.cycle, "interlock in idle changed status_o (spec 8.1: no flag, the "
                                  "record unchanged):\n      before " + kudu_tb::status_text(before.rec) +
                                  "\n      after  " + kudu_tb::status_text(now.rec));
    }
    if (bench.zero_watch.checked_cycles() - checked < after) {
      bench.sb.error(bench.cycle, "idle interlock: the drive-zero watch checked too few cycles");
    }
  }

  void rewrites(Args& args) {
    // One descriptor address, rewritten by the host at random times, also while the block
    // fetches it; every pulse is checked against the version the bus showed it reading.
    Bench& bench = bench_;
    const int pulses = static_cast<int>(args.integer("pulses", 240));
    const uint32_t table_entries = static_cast<uint32_t>(args.integer("entries", 40));
    apply_sources(args);
    std::vector<Tables> table_sets;
    for (int index = 0; index < 6; ++index) {
      table_sets.push_back(
          bench.put_tables(bench.random_tables(table_entries, 3.0), index % 2 == 0));
    }
    std::vector<Buffers> buffer_sets;
    for (int index = 0; index < 3; ++index) buffer_sets.push_back(bench.alloc_buffers(64, index != 1));
    Args shape = args;
    auto version = [&]() {
      const uint32_t fill = 1 + bench.rng() % 12, flat = 1 + bench.rng() % 16,
                     decay = bench.rng() % 9;
      Descriptor desc = build_desc(shape, fill, flat, decay);
      bench.randomize_desc(desc);
      const Tables& tables = table_sets[bench.rng() % table_sets.size()];
      const Buffers& buffers = buffer_sets[bench.rng() % buffer_sets.size()];
      desc.sp_base = static_cast<uint32_t>(tables.sp);
      desc.gain_base = static_cast<uint32_t>(tables.gain);
      desc.ff_base = static_cast<uint32_t>(tables.ff);
      desc.ucap_base = static_cast<uint32_t>(buffers.ucap);
      desc.vcap_base = static_cast<uint32_t>(buffers.vcap);
      desc.status_base = static_cast<uint32_t>(buffers.status);
      desc.cap_en = bench.rng() % 8 != 0;
      return desc;
    };
    const uint64_t addr = bench.host.alloc(128, 128);
    bench.host.place_descriptor(addr, version(), bench.cycle);
    bench.cfg.desc_addr = static_cast<uint32_t>(addr);
    // Room for three re-fetches before the first sample.
    bench.cfg.start_delay = static_cast<uint32_t>(args.integer("start_delay", 6));
    bench.cfg.adc_delay = static_cast<uint32_t>(args.integer("adc_delay", 0));
    int mixed = 0, torn = 0, done = 0;
    for (int index = 0; index < pulses; ++index) {
      for (const Buffers& buffers : buffer_sets) bench.prepare(buffers);
      // Sometimes start a rewrite shortly before the trigger, so that it lands during the fetch.
      bench.run_until([&] { return bench.cycle == bench.last_strobe + 1; }, 2ull * bench.div,
                      "tick");
      const uint64_t lead = bench.rng() % (bench.div / 2 - 4);
      bench.run(bench.div / 2 - 1 - lead);
      if (!bench.host.rewrite_busy() && bench.rng() % 10 < 6) {
        const Descriptor desc = version();
        bench.rewrites.push_back({desc.tag, false, false});
        bench.host.start_rewrite(addr, desc, static_cast<int>(bench.rng() % 8), bench.cycle);
      }
      Pulse& pulse = bench.trigger(PulseExpect{}, "rewrite");
      pulse.expect.allowed = {flag::kFlagDone, flag::kFlagSkipped | flag::kFlagTorn};
      const kudu_tb::DescVersion* whole = bench.host.latest_done(addr, pulse.trig_cycle);
      const int whole_seq = whole != nullptr ? whole->seq : 0;
      // And one more rewrite at a random time while the pulse runs.
      const uint64_t span = (pulse.start_delay + 36ull) * bench.div;
      const uint64_t when = pulse.trig_cycle + bench.rng() % span;
      bench.wait_end(pulse, [&] {
        if (bench.cycle == when && !bench.host.rewrite_busy()) {
          const Descriptor desc = version();
          bench.rewrites.push_back({desc.tag, false, false});
          bench.host.start_rewrite(addr, desc, static_cast<int>(bench.rng() % 30), bench.cycle);
        }
      });
      bench.settle();
      bool bad = pulse.failed;
      if ((pulse.pred.flags & flag::kFlagDone) != 0) {
        ++done;
        const kudu_tb::DescVersion* ran = pulse.version;
        uint64_t read_words[16], version_words[16];
        if (ran == nullptr) {
          bench.sb.error(pulse.end_cycle, "the tag read names no descriptor version", &pulse);
          bad = true;
        } else {
          kudu::encode_descriptor(pulse.pred.desc, read_words);
          kudu::encode_descriptor(ran->desc, version_words);
          if (!std::equal(read_words, read_words + 16, version_words)) {
            bench.sb.error(pulse.end_cycle, "the descriptor read mixes versions", &pulse);
            bad = true;
          } else if (ran->seq < whole_seq) {
            bench.sb.error(pulse.end_cycle,
                           "pulse ran an older version than the one whole at the trigger", &pulse);
            bad = true;
          } else if (ran->done_cycle > pulse.end_cycle) {
            bench.sb.error(pulse.end_cycle, "pulse ran a version not yet whole", &pulse);
            bad = true;
          }
        }
      }
      if ((pulse.pred.flags & flag::kFlagTorn) != 0) ++torn;
      if (bad) ++mixed;
    }
    int mid_pulse = 0, in_fetch = 0;
    for (const auto& log : bench.rewrites) {
      mid_pulse += log.while_busy ? 1 : 0;
      in_fetch += log.during_fetch ? 1 : 0;
    }
    std::printf("MEASURED mixed_settings_pulses=%d over %d mid-pulse rewrites (target 0, m >= 200)\n",
                mixed, mid_pulse);
    std::printf("MEASURED rewrites_during_fetch=%d torn_skips=%d done_pulses=%d of %d\n", in_fetch,
                torn, done, pulses);
    if (mixed != 0) bench.sb.error(bench.cycle, "pulses with mixed or wrong settings");
    if (mid_pulse < 200) bench.sb.error(bench.cycle, "fewer than 200 mid-pulse rewrites");
    if (in_fetch == 0) bench.sb.error(bench.cycle, "no rewrite landed during a fetch");
    args.absorb(shape);
  }

  void back_to_back(Args& args) {
    // Random descriptors on the ADC pins and, some of them, ext drive; each trigger follows
    // the previous pulse at once, and cfg_i changes mid-pulse act only at the next trigger.
    Bench& bench = bench_;
    const int pulses = static_cast<int>(args.integer("pulses", 7));
    apply_sources(args);
    std::vector<uint64_t> addrs;
    std::vector<Buffers> buffers;
    Args shape = args;
    for (int index = 0; index < pulses; ++index) {
      const uint32_t fill = 5 + bench.rng() % 36, flat = 5 + bench.rng() % 56,
                     decay = bench.rng() % 31;
      buffers.push_back(bench.alloc_buffers(fill + flat + decay, index % 2 == 0));
      Tables tables = bench.put_tables(bench.random_tables(fill + flat, 3.0), index % 2 == 1);
      Descriptor desc = build_desc(shape, fill, flat, decay);
      bench.randomize_desc(desc);
      desc.sp_base = static_cast<uint32_t>(tables.sp);
      desc.gain_base = static_cast<uint32_t>(tables.gain);
      desc.ff_base = static_cast<uint32_t>(tables.ff);
      desc.ucap_base = static_cast<uint32_t>(buffers.back().ucap);
      desc.vcap_base = static_cast<uint32_t>(buffers.back().vcap);
      desc.status_base = static_cast<uint32_t>(buffers.back().status);
      desc.det_emu = false;
      desc.emu_ext = index % 3 == 1;
      desc.cap_en = index != 4;
      addrs.push_back(bench.place(desc));
    }
    for (int index = 0; index < pulses; ++index) {
      bench.prepare(buffers[index]);
      bench.cfg.desc_addr = static_cast<uint32_t>(addrs[index]);
      bench.cfg.start_delay = 2 + bench.rng() % 4;
      bench.cfg.irq_en = index != 3;
      bench.cfg.rd_cache = bench.rng() % 16;
      bench.cfg.rd_prot = bench.rng() % 8;
      bench.cfg.wr_cache = bench.rng() % 16;
      bench.cfg.wr_prot = bench.rng() % 8;
      bench.cfg.adc_delay = bench.rng() % 16;
      Pulse& pulse = bench.trigger(expect_flags({flag::kFlagDone}), "back_to_back");
      bench.run(40);
      bench.cfg.desc_addr = static_cast<uint32_t>(addrs[(index + 1) % pulses]);
      bench.cfg.rd_cache = bench.rng() % 16;
      bench.cfg.wr_prot = bench.rng() % 8;
      bench.cfg.start_delay = 1;
      bench.cfg.adc_delay = bench.rng() % 16;
      bench.wait_end(pulse);
      bench.cfg.desc_addr = static_cast<uint32_t>(addrs[index]);
    }
    bench.cfg.adc_delay = 0;
    bench.settle();
    args.absorb(shape);
  }

  // Stalls of growing length from the middle of one sample: R (underrun), AW/W or B
  // (capture overflow). Prints the longest ridden out.
  void stall_lengths(Args& args, const std::string& channel) {
    Bench& bench = bench_;
    const int sample = static_cast<int>(args.integer("sample", 20));
    const std::vector<std::string> lengths = args.list("us");
    if (lengths.empty()) throw CaseFailed(args.where() + ": us=<list> is needed");
    const bool read = channel == "r";
    if (!read && channel != "w" && channel != "b") {
      throw CaseFailed(args.where() + ": channel is w or b");
    }
    const uint32_t overflow = read ? flag::kFlagUnderrun : flag::kFlagCapOverflow;
    double longest = 0;
    bool all_survived = true, last_failed = false;
    for (size_t step = 0; step < lengths.size(); ++step) {
      const double stall_us = std::stod(lengths[step]);
      Args pulse_args = args;
      pulse_args.set("stall_" + channel, "s" + std::to_string(sample) + "+mid:" + lengths[step] + "us");
      pulse_args.set("expect", read ? "done|aborted+underrun" : "done|aborted+cap_overflow");
      pulse_args.set("name", "stall_" + channel + "_" + lengths[step] + "us");
      Pulse* pulse = run_one(pulse_args);
      args.absorb(pulse_args);
      const bool cut = (pulse->pred.flags & overflow) != 0;
      std::printf("INFO %s stall %.2f us: %s\n", read ? "R" : (channel == "w" ? "AW/W" : "B"),
                  stall_us,
                  cut ? ("abort at sample " + std::to_string(pulse->pred.abort_index)).c_str()
                      : "ridden out");
      if (!cut && all_survived) longest = stall_us;
      if (cut) all_survived = false;
      if (step + 1 == lengths.size()) last_failed = cut;
    }
    const char* name = read ? "longest_read_stall_us"
                            : (channel == "w" ? "longest_write_stall_us" : "longest_bresp_stall_us");
    std::printf("MEASURED %s=%.2f (target 16): %s held for S us from mid-sample %d, longest S "
                "ridden out\n",
                name, longest, read ? "R valid" : (channel == "w" ? "AWREADY and WREADY" : "B"),
                sample);
    if (longest < 16) bench.sb.error(bench.cycle, std::string(name) + " below the 16 us target");
    if (!last_failed) {
      bench.sb.error(bench.cycle, "the longest stall did not bite: the sweep shows nothing");
    }
  }

  // A 16 us read stall started at many phases against the tick (9): each must be ridden out.
  void read_stall_phases(Args& args) {
    Bench& bench = bench_;
    const int sample = static_cast<int>(args.integer("sample", 20));
    const int phases = static_cast<int>(args.integer("phases", 16));
    const std::string stall = args.str("us", "16");
    std::vector<int> offsets;
    for (int index = 0; index < phases; ++index) offsets.push_back(index * bench.div / phases);
    for (const std::string& extra : args.list("extra")) offsets.push_back(std::stoi(extra));
    std::sort(offsets.begin(), offsets.end());
    offsets.erase(std::unique(offsets.begin(), offsets.end()), offsets.end());
    int underruns = 0;
    int64_t worst = -1;
    int worst_offset = -1;
    for (int offset : offsets) {
      Args pulse_args = args;
      pulse_args.set("stall_r", "s" + std::to_string(sample) + "+" + std::to_string(offset) + ":" +
                                    stall + "us");
      pulse_args.set("expect", "done");
      pulse_args.set("name", "stall16_phase_" + std::to_string(offset));
      Pulse* pulse = run_one(pulse_args);
      args.absorb(pulse_args);
      const bool cut = (pulse->pred.flags & flag::kFlagUnderrun) != 0;
      underruns += cut ? 1 : 0;
      std::printf("INFO R stall %s us from tick + %d cycles: %s, least slack %lld cycles\n",
                  stall.c_str(), offset, cut ? "underrun" : "ridden out",
                  static_cast<long long>(pulse->pred.stall_slack));
      if (!cut && pulse->pred.stall_slack >= 0 &&
          (worst < 0 || pulse->pred.stall_slack < worst)) {
        worst = pulse->pred.stall_slack;
        worst_offset = offset;
      }
    }
    std::printf("MEASURED read_stall_%sus_phases=%zu underruns=%d (target 0 at every phase)\n",
                stall.c_str(), offsets.size(), underruns);
    if (underruns == 0) {
      std::printf("MEASURED worst_phase_read_stall_us=%s (target 16): ridden out at every one of "
                  "%zu phases against the tick\n",
                  stall.c_str(), offsets.size());
    }
    std::printf("MEASURED worst_phase_read_stall_slack_cycles=%lld at tick + %d: least time from "
                "a table entry landing after the stall to its tick\n",
                static_cast<long long>(worst), worst_offset);
    if (static_cast<int>(offsets.size()) < 16) {
      bench.sb.case_error(bench.cycle, "fewer than 16 phases swept");
    }
    if (underruns != 0) bench.sb.error(bench.cycle, "a 16 us read stall underran (spec 9)");
  }

  // A 16 us AW/W (or B) stall started at many phases against the tick and, densely, around the
  // capture push of sample K (9): each must be ridden out. The stall is then grown at the phase
  // with the least capture slack until it overflows: the longest ridden out at the worst phase.
  void write_stall_phases(Args& args) {
    Bench& bench = bench_;
    const std::string channel = args.str("channel", "w");
    if (channel != "w" && channel != "b") throw CaseFailed(args.where() + ": channel is w or b");
    const bool aw_w = channel == "w";
    const int sample = static_cast<int>(args.integer("sample", 10));
    const int phases = static_cast<int>(args.integer("phases", 16));
    const std::string stall = args.str("us", "16");
    const uint64_t stall_cycles = parse_duration(stall + "us", bench.div, args.where());
    // Sample K's push (its dac_update_o) is the spec's strobe-to-DAC latency after its tick.
    const int push = kudu::ctrl_latency(static_cast<int>(args.integer("adc_delay", 0)));
    std::vector<int> offsets;
    for (int index = 0; index < phases; ++index) offsets.push_back(index * bench.div / phases);
    for (const std::string& extra : args.list("extra")) offsets.push_back(std::stoi(extra));
    for (const std::string& near : args.list("push")) offsets.push_back(push + std::stoi(near));
    std::sort(offsets.begin(), offsets.end());
    offsets.erase(std::unique(offsets.begin(), offsets.end()), offsets.end());
    if (!offsets.empty() && offsets.front() < 0) {
      throw CaseFailed(args.where() + ": a stall phase before tick " + std::to_string(sample));
    }
    const char* what = aw_w ? "AW/W" : "B";
    const std::string label = aw_w ? "write" : "bresp";

    // One pulse with the stall of `cycles` from tick K + offset; true if it was ridden out.
    auto run_stall = [&](int offset, uint64_t cycles, const std::string& expect, int64_t* slack) {
      Args pulse_args = args;
      pulse_args.set("stall_" + channel, "s" + std::to_string(sample) + "+" +
                                             std::to_string(offset) + ":" +
                                             std::to_string(cycles) + "c");
      pulse_args.set("expect", expect);
      pulse_args.set("name", "stall_" + channel + "_" + std::to_string(cycles) + "c_phase_" +
                                 std::to_string(offset));
      Pulse* pulse = run_one(pulse_args);
      args.absorb(pulse_args);
      if (slack != nullptr) *slack = pulse->pred.cap_slack;
      return (pulse->pred.flags & flag::kFlagCapOverflow) == 0;
    };

    int overflows = 0;
    int64_t worst = -1;
    int worst_offset = -1;
    bool worst_cut = false;
    for (int offset : offsets) {
      int64_t slack = -1;
      const bool ridden = run_stall(offset, stall_cycles, "done", &slack);
      overflows += ridden ? 0 : 1;
      std::printf("INFO %s stall %s us from tick + %d cycles (push %+d): %s, least capture slack "
                  "%lld cycles\n",
                  what, stall.c_str(), offset, offset - push,
                  ridden ? "ridden out" : "capture overflow", static_cast<long long>(slack));
      // The worst phase: the first that overflows, else the least slack.
      if (worst_cut) continue;
      if (!ridden) {
        worst_cut = true;
        worst_offset = offset;
      } else if (slack >= 0 && (worst < 0 || slack < worst)) {
        worst = slack;
        worst_offset = offset;
      }
    }
    std::printf("MEASURED %s_stall_%sus_phases=%zu overflows=%d (target 0 at every phase)\n",
                label.c_str(), stall.c_str(), offsets.size(), overflows);
    if (overflows == 0) {
      std::printf("MEASURED worst_phase_%s_stall_us=%s (target 16): ridden out at every one of %zu "
                  "phases against the tick; least capture slack %lld cycles at tick + %d (push "
                  "%+d)\n",
                  label.c_str(), stall.c_str(), offsets.size(), static_cast<long long>(worst),
                  worst_offset, worst_offset - push);
    }
    if (static_cast<int>(offsets.size()) < 16) {
      bench.sb.case_error(bench.cycle, "fewer than 16 phases swept");
    }
    if (overflows != 0) {
      bench.sb.error(bench.cycle, std::string("a 16 us ") + what +
                                      " stall overflowed the capture store (spec 9)");
    }
    if (worst_offset < 0) {
      bench.sb.error(bench.cycle, "no phase gave a capture slack: the sweep shows nothing");
      return;
    }

    // Grow the stall at the worst phase: the listed lengths up to the first that overflows, then
    // halving to the cycle between the longest ridden out and the shortest overflowing.
    std::vector<uint64_t> grow;
    for (const std::string& length : args.list("grow")) {
      grow.push_back(parse_duration(length + "us", bench.div, args.where()));
    }
    std::sort(grow.begin(), grow.end());
    uint64_t ridden_max = worst_cut ? 0 : stall_cycles;
    uint64_t cut_min = worst_cut ? stall_cycles : 0;
    const std::string either = "done|aborted+cap_overflow";
    if (!worst_cut) {
      for (uint64_t cycles : grow) {
        if (cycles <= stall_cycles) continue;
        if (run_stall(worst_offset, cycles, either, nullptr)) {
          ridden_max = cycles;
        } else {
          cut_min = cycles;
          break;
        }
      }
    } else {
      for (auto length = grow.rbegin(); length != grow.rend(); ++length) {
        if (*length >= stall_cycles) continue;
        if (run_stall(worst_offset, *length, either, nullptr)) {
          ridden_max = *length;
          break;
        }
        cut_min = *length;
      }
    }
    if (cut_min == 0) {
      bench.sb.error(bench.cycle, "the longest " + std::string(what) +
                                      " stall listed did not overflow: the growth shows nothing");
      return;
    }
    if (ridden_max == 0) {
      bench.sb.error(bench.cycle, "the shortest " + std::string(what) +
                                      " stall listed overflowed: the growth shows nothing");
      return;
    }
    while (cut_min - ridden_max > 1) {
      const uint64_t middle = ridden_max + (cut_min - ridden_max) / 2;
      if (run_stall(worst_offset, middle, either, nullptr)) {
        ridden_max = middle;
      } else {
        cut_min = middle;
      }
    }
    const double longest_us = static_cast<double>(ridden_max) / kCyclesPerUs;
    std::printf("MEASURED longest_%s_stall_worst_phase_us=%.3f (target 16): %llu cycles from tick + "
                "%d (push %+d), the longest %s stall ridden out there; %llu overflows\n",
                label.c_str(), longest_us, static_cast<unsigned long long>(ridden_max), worst_offset,
                worst_offset - push, what, static_cast<unsigned long long>(cut_min));
    if (ridden_max < 16ull * kCyclesPerUs) {
      bench.sb.error(bench.cycle, "longest_" + label + "_stall_worst_phase_us below the 16 us target");
    }
  }

  void report_delays() {
    const auto& by_delay = bench_.sb.latency_by_delay();
    for (int delay = 0; delay <= kMaxAdcDelay; ++delay) {
      const auto& range = by_delay[delay];
      if (range.second < 0) continue;
      std::printf("MEASURED strobe_to_dac_cycles_delay%d=%d (target <= %d; spec 18 + %d)\n", delay,
                  range.second, kMaxStrobeToDac, delay);
      if (range.first != range.second || range.second != kudu::ctrl_latency(delay)) {
        bench_.sb.error(bench_.cycle, "strobe to DAC at adc_delay " + std::to_string(delay) +
                                          " ranged " + std::to_string(range.first) + ".." +
                                          std::to_string(range.second));
      }
      if (range.second > kMaxStrobeToDac) {
        bench_.sb.error(bench_.cycle, "strobe to DAC above 32 cycles");
      }
    }
  }

  Bench& bench_;
  std::map<std::string, std::string> defaults_;
  std::map<std::string, std::string> set_where_;
  std::set<std::string> used_any_;
};

void print_latency(Bench& bench) {
  const int hi = bench.sb.latency_max();
  if (hi < 0) {
    bench.sb.error(bench.cycle, "no dac_update_o seen");
    return;
  }
  std::printf("MEASURED strobe_to_dac_cycles=%d (target <= %d)\n", hi, kMaxStrobeToDac);
  if (hi > kMaxStrobeToDac) bench.sb.error(bench.cycle, "strobe to DAC latency above 32 cycles");
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  // An RTL assertion ends the case through the harness, so it still reports.
  ctx->fatalOnError(false);
  // commandArgsPlusMatch returns a shared buffer: copy each answer at once.
  auto plus_arg = [&ctx](const char* name) {
    const std::string match = ctx->commandArgsPlusMatch(name);
    const std::string prefix = std::string("+") + name;
    return match.size() >= prefix.size() ? match.substr(prefix.size()) : std::string();
  };
  const std::string case_name = plus_arg("case=");
  const std::string seed_text = plus_arg("seed=");
  const uint32_t seed = seed_text.empty() ? 1u : static_cast<uint32_t>(std::stoul(seed_text));
  const std::string case_dir_arg = plus_arg("casedir=");
  const std::string case_dir = case_dir_arg.empty() ? "tests/cases" : case_dir_arg;
  const std::string debug_from = plus_arg("debug_from=");
  const std::string debug_to = plus_arg("debug_to=");
  const bool verbose = ctx->commandArgsPlusMatch("verbose")[0] != '\0';

  Bench bench(ctx.get(), seed);
  if (!debug_from.empty()) bench.debug_from = std::stoull(debug_from);
  if (!debug_to.empty()) bench.debug_to = std::stoull(debug_to);
  bench.sb.set_verbose(verbose);
  std::printf("INFO case %s seed %u SAMPLE_DIV %d MAX_SAMPLES %d BURST_LEN %d\n", case_name.c_str(),
              seed, bench.div, bench.max_samples, bench.burst_len);
  bool ran = false;
  try {
    const std::vector<Command> commands = read_case(case_dir, case_name + ".case");
    ran = true;
    bench.rst_n = false;
    bench.run(5);
    bench.rst_n = true;
    CaseRunner runner(bench);
    runner.run(commands);
    // Let the model catch up, then close the books.
    bench.run(2ull * bench.div);
    bench.sb.finish();
  } catch (const CaseFailed& failure) {
    std::printf("ERROR case stopped: %s\n", failure.what());
    bench.sb.error(bench.cycle, "case stopped");
  }
  if (ran) print_latency(bench);

  for (const std::string& violation : bench.mem.violations()) {
    std::printf("ERROR AXI: %s\n", violation.c_str());
  }
  int pulses = 0, failed_pulses = 0;
  for (const auto& pulse : bench.sb.pulses()) {
    ++pulses;
    failed_pulses += pulse->failed ? 1 : 0;
  }
  const int errors = bench.sb.errors() + bench.mem.violation_count();
  const bool real = ran && pulses > 0 && bench.sb.samples_checked() > 0 &&
                    bench.sb.mon_checked() > 0 && bench.sb.records_checked() > 0;
  const bool pass = errors == 0 && real && !ctx->gotError();
  std::printf(
      "RESULT top_%s %s: pulses=%d failed_pulses=%d samples=%llu ticks=%llu monitor=%llu "
      "records=%llu captures=%llu axi_violations=%d errors=%d cycles=%llu max_rd_out=%d "
      "max_wr_out=%d\n",
      case_name.c_str(), pass ? "PASS" : "FAIL", pulses, failed_pulses,
      static_cast<unsigned long long>(bench.sb.samples_checked()),
      static_cast<unsigned long long>(bench.sb.ticks_checked()),
      static_cast<unsigned long long>(bench.sb.mon_checked()),
      static_cast<unsigned long long>(bench.sb.records_checked()),
      static_cast<unsigned long long>(bench.sb.captures_checked()), bench.mem.violation_count(),
      errors, static_cast<unsigned long long>(bench.cycle), bench.mem.max_reads_outstanding(),
      bench.mem.max_writes_outstanding());
  bench.top->final();
  kudu_cov::write();
  return pass ? 0 : 1;
}
