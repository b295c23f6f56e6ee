// =============================================================================
// cm_stream.cpp : export stream records, decoder and handshake monitor
// =============================================================================

#include "cm_stream.h"

#include <cstdio>

namespace cm {
namespace diag {

namespace {

// =============================================================================
// Bit reader
// =============================================================================
class BitReader {
 public:
  BitReader(const std::vector<bool>& bits, size_t& pos) : bits_(bits), pos_(pos) {}

  bool take(unsigned n, uint64_t& v) {
    if (pos_ + n > bits_.size()) return false;
    v = 0;
    for (unsigned i = 0; i < n; ++i)
      if (bits_[pos_ + i]) v |= uint64_t{1} << i;
    pos_ += n;
    return true;
  }
  size_t left() const { return bits_.size() - pos_; }

 private:
  const std::vector<bool>& bits_;
  size_t& pos_;
};

bool one_hot(unsigned v) { return v != 0 && (v & (v - 1)) == 0; }

}  // namespace

// =============================================================================
// Text
// =============================================================================
std::string record_text(const MemCfg& c, const Record& r) {
  char buf[160];
  std::snprintf(buf, sizeof buf, "%s row %u col %u mask 0x%02x syndrome %s",
                r.partial ? "partial" : "whole", r.prow, r.pcol, r.mask,
                to_hex(r.syndrome, c.width).c_str());
  return buf;
}

std::string group_text(const Group& g) {
  char buf[128];
  std::snprintf(buf, sizeof buf, "memory %u pass %u element %u (%u reads), %zu records", g.mem,
                g.pass, g.elem, g.reads, g.records.size());
  return buf;
}

unsigned record_header_bits(const MemCfg& c, unsigned reads) {
  return 2 + c.addr_bits + reads;
}

// =============================================================================
// Syndrome
// =============================================================================
bool decompress_syndrome(const std::vector<bool>& bits, size_t& pos, unsigned width, Word& out,
                         std::string& why) {
  BitReader in(bits, pos);
  out = zero_word();
  const unsigned symbols = (width + kSymbolBits - 1) / kSymbolBits;
  for (unsigned s = 0; s < symbols; ++s) {
    uint64_t flag = 0;
    uint64_t kind = 0;
    uint64_t value = 0;
    if (!in.take(1, flag)) {
      why = "group ends inside a syndrome";
      return false;
    }
    if (flag == 0) continue;
    if (!in.take(1, kind)) {
      why = "group ends inside a syndrome";
      return false;
    }
    if (kind == 0) {
      if (!in.take(3, value)) {
        why = "group ends inside a one-hot symbol";
        return false;
      }
      value = uint64_t{1} << value;
    } else {
      if (!in.take(kSymbolBits, value)) {
        why = "group ends inside a raw symbol";
        return false;
      }
      if (value == 0 || one_hot(unsigned(value))) {
        char buf[96];
        std::snprintf(buf, sizeof buf, "symbol %u sent raw as 0x%02x, which has a shorter code", s,
                      unsigned(value));
        why = buf;
        return false;
      }
    }
    for (unsigned b = 0; b < kSymbolBits; ++b) {
      if (!((value >> b) & 1u)) continue;
      const unsigned io = s * kSymbolBits + b;
      if (io >= width) {
        char buf[96];
        std::snprintf(buf, sizeof buf, "syndrome bit %u set above the width %u", io, width);
        why = buf;
        return false;
      }
      set_bit(out, io, true);
    }
  }
  return true;
}

// =============================================================================
// Decoder
// =============================================================================
void StreamDecoder::push(const Nibble& n) {
  ++nibbles_seen_;
  if (n.first) {
    if (open_) {
      ++dropped_;
      dropped_nibbles_ += unsigned(current_.size());
    }
    current_.clear();
    open_ = true;
  } else if (!open_) {
    ++stray_;
    return;
  }
  current_.push_back(n);
  if (!n.last) return;

  Group g;
  std::string why;
  if (decode(current_, g, why)) {
    groups_.push_back(g);
  } else {
    char buf[64];
    std::snprintf(buf, sizeof buf, "group %zu (%zu nibbles): ", groups_.size(), current_.size());
    errors_.push_back(buf + why);
  }
  current_.clear();
  open_ = false;
}

bool StreamDecoder::decode(const std::vector<Nibble>& nibbles, Group& g, std::string& why) const {
  std::vector<bool> bits;
  bits.reserve(nibbles.size() * 4);
  for (const Nibble& n : nibbles)
    for (unsigned b = 0; b < 4; ++b) bits.push_back((n.data >> b) & 1u);
  g.nibbles = unsigned(nibbles.size());

  size_t pos = 0;
  BitReader in(bits, pos);
  uint64_t type = 0, mem = 0, pass = 0, elem = 0, reads = 0;
  if (!in.take(1, type) || !in.take(5, mem) || !in.take(4, pass) || !in.take(6, elem) ||
      !in.take(3, reads)) {
    why = "group shorter than an element marker";
    return false;
  }
  if (type != 0) {
    why = "group does not start with an element marker";
    return false;
  }
  g.mem   = unsigned(mem);
  g.pass  = unsigned(pass);
  g.elem  = unsigned(elem);
  g.reads = unsigned(reads) + 1;
  if (g.mem >= table_.size() || !table_[g.mem].present) {
    why = "marker names memory " + std::to_string(g.mem) + ", which is not in the table";
    return false;
  }
  const MemCfg& c = table_[g.mem];
  const unsigned row_bits = c.addr_bits - c.col_bits;

  while (true) {
    if (in.left() < 4) {
      uint64_t pad = 0;
      g.pad_bits = unsigned(in.left());
      in.take(g.pad_bits, pad);
      if (pad != 0) {
        why = "padding bits not zero";
        return false;
      }
      break;
    }
    uint64_t rtype = 0, partial = 0, row = 0, col = 0, mask = 0;
    in.take(1, rtype);
    if (rtype != 1) {
      char buf[96];
      std::snprintf(buf, sizeof buf, "item %zu: type bit 0 with %zu bits left (marker or long padding)",
                    g.records.size(), in.left() + 1);
      why = buf;
      return false;
    }
    if (!in.take(1, partial) || !in.take(row_bits, row) || !in.take(c.col_bits, col) ||
        !in.take(g.reads, mask)) {
      why = "group ends inside a record header";
      return false;
    }
    Record r;
    r.partial = partial != 0;
    r.prow    = uint32_t(row);
    r.pcol    = uint32_t(col);
    r.mask    = uint32_t(mask);
    const size_t before = pos;
    std::string syn_why;
    if (!decompress_syndrome(bits, pos, c.width, r.syndrome, syn_why)) {
      why = "record " + std::to_string(g.records.size()) + ": " + syn_why;
      return false;
    }
    r.syn_bits = unsigned(pos - before);
    if (r.mask == 0) {
      why = "record " + std::to_string(g.records.size()) + " has an empty read mask";
      return false;
    }
    if (is_zero(r.syndrome)) {
      why = "record " + std::to_string(g.records.size()) + " has a zero syndrome";
      return false;
    }
    g.syn_bits += r.syn_bits;
    g.records.push_back(r);
  }
  if (g.records.empty()) {
    why = "group without a fault record";
    return false;
  }
  return true;
}

// =============================================================================
// Handshake monitor
// =============================================================================
void StreamMonitor::sample(bool valid, bool ready, unsigned data, bool first, bool last) {
  ++cycle_;
  if (held_) {
    if (!valid) {
      if (cut_allowed_) {
        ++cuts_;
      } else if (errors_.size() < 8) {
        errors_.push_back("sample " + std::to_string(cycle_) +
                          ": valid fell without a transfer");
      }
    } else if ((data & 0xfu) != held_data_ || first != held_first_ || last != held_last_) {
      if (!cut_allowed_ && errors_.size() < 8)
        errors_.push_back("sample " + std::to_string(cycle_) + ": payload changed while stalled");
    }
  }
  held_       = valid && !ready;
  held_data_  = data & 0xfu;
  held_first_ = first;
  held_last_  = last;
  if (valid && ready) {
    ++transfers_;
    cut_allowed_ = false;
  }
  if (valid && !ready) ++stalls_;
}

}  // namespace diag
}  // namespace cm
