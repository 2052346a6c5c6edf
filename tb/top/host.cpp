// Host model of the kudu-llrf harness (see host.h).
#include "host.h"

#include <cstdio>
#include <stdexcept>

namespace kudu_tb {

namespace {
constexpr int kDescWords = 16;
constexpr int kTagWordLast = 15;
constexpr uint64_t kPage = 4096;
}  // namespace

uint64_t Host::alloc(uint64_t bytes, uint64_t align) {
  const uint64_t base = (next_free_ + align - 1) / align * align;
  next_free_ = base + bytes;
  if (next_free_ > mem_.size_bytes()) throw std::runtime_error("host: memory model too small");
  return base;
}

uint64_t Host::alloc_across_page(uint64_t bytes, uint64_t before) {
  const uint64_t page = (next_free_ + before + kPage - 1) / kPage * kPage;
  const uint64_t base = page - before;
  next_free_ = base + bytes;
  if (next_free_ > mem_.size_bytes()) throw std::runtime_error("host: memory model too small");
  return base;
}

void Host::write_table(uint64_t base, const std::vector<kudu::Cplx>& values) {
  for (size_t index = 0; index < values.size(); ++index) {
    mem_.poke(base + 8 * index, kudu::pack_cplx(values[index]));
  }
}

std::vector<kudu::TableEntry> Host::read_tables(const kudu::Descriptor& desc) const {
  std::vector<kudu::TableEntry> tables(desc.n_tab());
  for (uint32_t index = 0; index < desc.n_tab(); ++index) {
    if (desc.fb_en) {
      tables[index].sp = kudu::unpack_cplx(mem_.peek(desc.sp_base + 8ull * index), 18);
      tables[index].gain = kudu::unpack_cplx(mem_.peek(desc.gain_base + 8ull * index), 18);
    }
    if (desc.ff_en) {
      tables[index].ff = kudu::unpack_cplx(mem_.peek(desc.ff_base + 8ull * index), 18);
    }
  }
  return tables;
}

const DescVersion& Host::place_descriptor(uint64_t addr, const kudu::Descriptor& desc,
                                          uint64_t now) {
  uint64_t words[kDescWords];
  kudu::encode_descriptor(desc, words);
  for (int word = 0; word < kDescWords; ++word) mem_.poke(addr + 8 * word, words[word]);
  DescVersion& version = versions_[desc.tag];
  version.desc = desc;
  version.addr = addr;
  version.first_write_cycle = now;
  version.done_cycle = now;
  version.done = true;
  version.seq = ++seq_at_addr_[addr];
  mem_.add_descriptor_addr(addr);
  return version;
}

void Host::start_rewrite(uint64_t addr, const kudu::Descriptor& desc, int max_gap, uint64_t now) {
  if (rewrite_busy()) throw std::logic_error("host: a rewrite is already in progress");
  uint64_t words[kDescWords];
  kudu::encode_descriptor(desc, words);
  DescVersion& version = versions_[desc.tag];
  version.desc = desc;
  version.addr = addr;
  version.done = false;
  version.seq = ++seq_at_addr_[addr];
  mem_.add_descriptor_addr(addr);
  // Word 15 (new tag) first, then the body, then word 0 (new tag) last.
  std::vector<int> order{kTagWordLast};
  for (int word = 1; word < kTagWordLast; ++word) order.push_back(word);
  order.push_back(0);
  uint64_t when = now;
  std::uniform_int_distribution<int> gap(0, max_gap);
  for (int word : order) {
    pending_.push_back({when, addr + 8ull * word, words[word], desc.tag, word == 0});
    when += 1 + gap(rng_);  // each write completes before the next starts
  }
}

int Host::tick(uint64_t cycle) {
  int landed = 0;
  while (!pending_.empty() && pending_.front().cycle <= cycle) {
    const WordWrite write = pending_.front();
    pending_.pop_front();
    mem_.poke(write.addr, write.data);
    DescVersion& version = versions_[write.tag];
    if (write.addr % 128 == 8ull * kTagWordLast) version.first_write_cycle = cycle;
    if (write.last) {
      version.done = true;
      version.done_cycle = cycle;
    }
    ++landed;
  }
  return landed;
}

const DescVersion* Host::version_by_tag(uint32_t tag) const {
  const auto found = versions_.find(tag);
  return found == versions_.end() ? nullptr : &found->second;
}

const DescVersion* Host::latest_done(uint64_t addr, uint64_t before_cycle) const {
  const DescVersion* best = nullptr;
  for (const auto& entry : versions_) {
    const DescVersion& version = entry.second;
    if (version.addr != addr || !version.done || version.done_cycle >= before_cycle) continue;
    if (best == nullptr || version.seq > best->seq) best = &version;
  }
  return best;
}

void Host::fill_canary(uint64_t base, uint64_t words) {
  for (uint64_t index = 0; index < words; ++index) mem_.poke(base + 8 * index, kCanary);
  canary_at_[base] = words;
}

uint64_t Host::canary_words(uint64_t base) const {
  const auto found = canary_at_.find(base);
  return found == canary_at_.end() ? 0 : found->second;
}

StatusRec Host::read_status(uint64_t base) const {
  const uint64_t word0 = mem_.peek(base);
  const uint64_t word1 = mem_.peek(base + 8);
  const uint64_t word2 = mem_.peek(base + 16);
  const uint64_t word3 = mem_.peek(base + 24);
  StatusRec rec;
  rec.tag = static_cast<uint32_t>(word0);
  rec.pulse_count = static_cast<uint32_t>(word0 >> 32);
  rec.flags = static_cast<uint32_t>(word1);
  rec.abort_index = static_cast<uint16_t>(word1 >> 32);
  rec.sat_count = static_cast<uint16_t>(word1 >> 48);
  rec.ignored_trigs = static_cast<uint16_t>(word2);
  rec.emu_sat_count = static_cast<uint16_t>(word2 >> 16);
  rec.reserved = static_cast<uint32_t>(word2 >> 32);
  rec.peak_drive_sq = static_cast<uint32_t>(word3);
  rec.peak_field_sq = static_cast<uint32_t>(word3 >> 32);
  return rec;
}

bool Host::status_is_canary(uint64_t base) const {
  for (uint64_t word = 0; word < kStatusWords; ++word) {
    if (mem_.peek(base + 8 * word) != kCanary) return false;
  }
  return true;
}

std::string status_text(const StatusRec& rec) {
  char text[320];
  std::snprintf(text, sizeof text,
                "tag 0x%08x count %u flags 0x%05x abort_index %u sat_count %u ignored %u "
                "emu_sat_count %u reserved 0x%x peak_drive_sq %u peak_field_sq %u",
                rec.tag, rec.pulse_count, rec.flags, rec.abort_index, rec.sat_count,
                rec.ignored_trigs, rec.emu_sat_count, rec.reserved, rec.peak_drive_sq,
                rec.peak_field_sq);
  return text;
}

}  // namespace kudu_tb
