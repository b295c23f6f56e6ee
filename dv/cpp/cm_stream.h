// =============================================================================
// cm_stream.h : export stream records, decoder and handshake monitor
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "cm_mem_cfg.h"

namespace cm {
namespace diag {

// =============================================================================
// Stream items
// =============================================================================
constexpr unsigned kMarkerBits  = 19;   // type, mem_id 5, pass 4, element 6, reads - 1 3
constexpr unsigned kSymbolBits  = 8;
constexpr unsigned kMaxReads    = 8;

struct Record {
  bool     partial  = false;
  uint32_t prow     = 0;
  uint32_t pcol     = 0;
  uint32_t mask     = 0;    // bit i for read position i
  Word     syndrome{};
  unsigned syn_bits = 0;    // length of the compressed syndrome on the stream

  bool same_content(const Record& o) const {
    return partial == o.partial && prow == o.prow && pcol == o.pcol && mask == o.mask &&
           syndrome == o.syndrome;
  }
};

struct Group {
  unsigned            mem   = 0;
  unsigned            pass  = 0;
  unsigned            elem  = 0;
  unsigned            reads = 0;   // R, read count of the element
  std::vector<Record> records;

  // Bit accounting of the group as sent
  unsigned nibbles  = 0;
  unsigned syn_bits = 0;   // compressed syndromes
  unsigned pad_bits = 0;
};

struct Nibble {
  uint8_t data  = 0;
  bool    first = false;
  bool    last  = false;
};

std::string record_text(const MemCfg& c, const Record& r);
std::string group_text(const Group& g);

// Bits of one record without its syndrome: type, partial, row, column, mask
unsigned record_header_bits(const MemCfg& c, unsigned reads);

// =============================================================================
// Decoder
// =============================================================================
// Takes the transfers of the stream in order. A group is kept once its last
// nibble arrives; a first nibble inside an unfinished group drops that group,
// as a receiver does after a reset or abort cut it.
class StreamDecoder {
 public:
  explicit StreamDecoder(const MemTable& table) : table_(table) {}

  void push(const Nibble& n);
  void push(const std::vector<Nibble>& v) {
    for (const Nibble& n : v) push(n);
  }

  const std::vector<Group>& groups() const { return groups_; }
  void clear_groups() { groups_.clear(); }
  unsigned dropped_groups() const { return dropped_; }
  unsigned dropped_nibbles() const { return dropped_nibbles_; }
  unsigned stray_nibbles() const { return stray_; }
  size_t pending_nibbles() const { return open_ ? current_.size() : 0; }
  bool in_group() const { return open_; }
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t nibbles_seen() const { return nibbles_seen_; }

 private:
  bool decode(const std::vector<Nibble>& nibbles, Group& g, std::string& why) const;

  MemTable table_;
  std::vector<Nibble> current_;
  bool open_ = false;
  std::vector<Group> groups_;
  std::vector<std::string> errors_;
  unsigned dropped_ = 0;
  unsigned dropped_nibbles_ = 0;
  unsigned stray_ = 0;
  uint64_t nibbles_seen_ = 0;
};

// Decompression of one syndrome from a bit reader position; returns false on
// a code that the compressor never sends
bool decompress_syndrome(const std::vector<bool>& bits, size_t& pos, unsigned width, Word& out,
                         std::string& why);

// =============================================================================
// Handshake monitor
// =============================================================================
// Valid and payload must hold until the transfer, except across a reset or an
// abort, which the test announces with allow_cut.
class StreamMonitor {
 public:
  // One sample per cycle, taken before the rising edge
  void sample(bool valid, bool ready, unsigned data, bool first, bool last);
  void allow_cut() { cut_allowed_ = true; }

  uint64_t transfers() const { return transfers_; }
  uint64_t stalls() const { return stalls_; }        // cycles with valid and not ready
  uint64_t cuts() const { return cuts_; }            // valid fell without a transfer
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  bool     held_       = false;
  unsigned held_data_  = 0;
  bool     held_first_ = false;
  bool     held_last_  = false;
  bool     cut_allowed_ = false;
  uint64_t cycle_      = 0;
  uint64_t transfers_  = 0;
  uint64_t stalls_     = 0;
  uint64_t cuts_       = 0;
  std::vector<std::string> errors_;
};

}  // namespace diag
}  // namespace cm
