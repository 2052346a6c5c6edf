// Host model of the kudu-llrf harness: places descriptors, tables and buffers
// in the memory model, rewrites a descriptor at any time with the tag protocol
// of specification section 5.1, and reads back captures and status records.
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "kudu_model.h"

namespace kudu_tb {

// A status record as it sits in memory (specification section 5.4): four words.
struct StatusRec {
  uint32_t tag = 0;
  uint32_t pulse_count = 0;
  uint32_t flags = 0;
  uint16_t abort_index = 0;
  uint16_t sat_count = 0;
  uint16_t ignored_trigs = 0;
  uint16_t emu_sat_count = 0;
  uint32_t reserved = 0;
  uint32_t peak_drive_sq = 0;
  uint32_t peak_field_sq = 0;
  bool operator==(const StatusRec& other) const {
    return tag == other.tag && pulse_count == other.pulse_count && flags == other.flags &&
           abort_index == other.abort_index && sat_count == other.sat_count &&
           ignored_trigs == other.ignored_trigs && emu_sat_count == other.emu_sat_count &&
           reserved == other.reserved && peak_drive_sq == other.peak_drive_sq &&
           peak_field_sq == other.peak_field_sq;
  }
  bool operator!=(const StatusRec& other) const { return !(*this == other); }
};
// Field by field, for messages.
std::string status_text(const StatusRec& rec);

// One version of a descriptor the host has put (or is putting) in memory.
struct DescVersion {
  kudu::Descriptor desc;
  uint64_t addr = 0;
  uint64_t first_write_cycle = 0;  // word 15 landed
  uint64_t done_cycle = 0;         // word 0 landed: the version is whole
  bool done = false;
  int seq = 0;                     // order of versions at this address
};

class Host {
 public:
  // Canary: neither lane is the sign extension of an 18-bit value, so no
  // capture or status word the block writes can look like it.
  static constexpr uint64_t kCanary = 0xA5C3F00DA5C3F00Dull;
  static constexpr uint64_t kStatusWords = 4;  // the record is 32 bytes, 32-byte aligned

  Host(AxiMem& mem, uint32_t seed) : mem_(mem), rng_(seed) {}

  // Bump allocator over the memory model.
  uint64_t alloc(uint64_t bytes, uint64_t align);
  // Places the next allocation so that it starts `before` bytes below a 4 KB boundary.
  uint64_t alloc_across_page(uint64_t bytes, uint64_t before);

  void write_table(uint64_t base, const std::vector<kudu::Cplx>& values);
  // The tables a descriptor's pulse reads, zero where a table is disabled.
  std::vector<kudu::TableEntry> read_tables(const kudu::Descriptor& desc) const;

  // Writes a whole descriptor at once (no pulse may be fetching it).
  const DescVersion& place_descriptor(uint64_t addr, const kudu::Descriptor& desc, uint64_t now);
  // Starts a rewrite with the tag protocol: word 15, words 1 to 14, word 0,
  // one word at a time, random gaps of 0..max_gap cycles between them.
  void start_rewrite(uint64_t addr, const kudu::Descriptor& desc, int max_gap, uint64_t now);
  bool rewrite_busy() const { return !pending_.empty(); }
  // Performs the word writes due in this cycle; returns how many landed.
  int tick(uint64_t cycle);

  const DescVersion* version_by_tag(uint32_t tag) const;
  const DescVersion* latest_done(uint64_t addr, uint64_t before_cycle) const;
  uint32_t new_tag() { return next_tag_++; }

  void fill_canary(uint64_t base, uint64_t words);
  // Words last filled with the canary from this base (0 if never).
  uint64_t canary_words(uint64_t base) const;
  StatusRec read_status(uint64_t base) const;
  bool status_is_canary(uint64_t base) const;
  uint64_t read_word(uint64_t addr) const { return mem_.peek(addr); }
  bool in_memory(uint64_t addr, uint64_t bytes) const { return addr + bytes <= mem_.size_bytes(); }

 private:
  struct WordWrite {
    uint64_t cycle;
    uint64_t addr;
    uint64_t data;
    uint32_t tag;
    bool last;  // word 0: the version is whole
  };

  AxiMem& mem_;
  std::mt19937 rng_;
  uint64_t next_free_ = 0x1000;
  uint32_t next_tag_ = 0x51A70001u;
  std::deque<WordWrite> pending_;
  std::map<uint32_t, DescVersion> versions_;
  std::map<uint64_t, int> seq_at_addr_;
  std::map<uint64_t, uint64_t> canary_at_;
};

}  // namespace kudu_tb
