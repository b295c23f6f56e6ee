// =============================================================================
// cm_diag_model.cpp : syndrome CAM, compressor and export stream model
// =============================================================================

#include "cm_diag_model.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <tuple>

namespace cm {
namespace diag {

// =============================================================================
// CAM
// =============================================================================
CamModel::CamModel(unsigned inflight)
    : limit_(inflight < kCamEntries ? kCamEntries - inflight : 1) {}

void CamModel::close_oldest(bool partial) {
  const Entry& e = open_.front();
  CamEvent ev;
  ev.pass            = e.pass;
  ev.elem            = e.elem;
  ev.rec.partial     = partial;
  ev.rec.prow        = e.prow;
  ev.rec.pcol        = e.pcol;
  ev.rec.mask        = e.mask;
  ev.rec.syndrome    = e.syndrome;
  events_.push_back(ev);
  element_has_records_ = true;
  if (partial) ++partial_closes_;
  open_.pop_front();
}

void CamModel::step(const CamInput& in) {
  if (in.read && in.fail) {
    // Only open entries match, and every open entry belongs to the element in
    // progress, so the key reduces to the physical address
    auto hit = std::find_if(open_.begin(), open_.end(), [&](const Entry& e) {
      return e.prow == in.prow && e.pcol == in.pcol;
    });
    if (hit != open_.end()) {
      hit->mask |= 1u << in.rpos;
      hit->syndrome = or_word(hit->syndrome, in.syndrome);
      ++hits_;
      if (open_.size() >= limit_) ++full_hits_;
    } else {
      if (open_.size() >= limit_) close_oldest(true);
      open_.push_back(Entry{in.prow, in.pcol, in.pass, in.elem, 1u << in.rpos, in.syndrome});
      max_open_ = std::max(max_open_, unsigned(open_.size()));
    }
  }

  if (in.elem_end) {
    while (!open_.empty()) close_oldest(false);
    if (element_has_records_) {
      CamEvent ev;
      ev.group_end = true;
      ev.pass      = in.pass;
      ev.elem      = in.elem;
      events_.push_back(ev);
    }
    element_has_records_ = false;
  }
}

// =============================================================================
// Prediction
// =============================================================================
MemoryPrediction predict_memory(const MemCfg& c, unsigned mem, const ref::Algorithm& alg,
                                const ref::MemRun& run) {
  MemoryPrediction p;
  p.mem = mem;
  CamModel cam(c.max_inflight());
  p.full_limit = cam.full_limit();

  for (const ref::BusOp& b : run.ops) {
    if (b.kind == ref::BusKind::REPAIR || b.op.run != ref::RunKind::MAIN) continue;
    CamInput in;
    in.read     = b.kind == ref::BusKind::READ;
    in.fail     = in.read && b.fail;
    in.elem_end = b.op.elem_end;
    in.pass     = b.op.bkg;
    in.elem     = b.op.elem;
    in.rpos     = b.op.rpos;
    in.prow     = c.phys_row(c.lrow_of(b.addr));
    in.pcol     = c.phys_col(c.lcol_of(b.addr));
    in.syndrome = b.syndrome;
    if (in.fail) ++p.fail_reads;
    cam.step(in);
  }
  p.events    = cam.events();
  p.max_open  = cam.max_open();
  p.full_hits = cam.full_hits();

  // Groups from the closing order
  bool open_group = false;
  for (const CamEvent& ev : p.events) {
    if (ev.group_end) {
      if (!open_group || p.groups.back().pass != ev.pass || p.groups.back().elem != ev.elem) {
        p.error = "group end without records of its element";
        break;
      }
      open_group = false;
      continue;
    }
    if (!open_group) {
      Group g;
      g.mem   = mem;
      g.pass  = ev.pass;
      g.elem  = ev.elem;
      g.reads = ev.elem < alg.elements.size() ? alg.elements[ev.elem].reads() : 0;
      p.groups.push_back(g);
      open_group = true;
    } else if (p.groups.back().pass != ev.pass || p.groups.back().elem != ev.elem) {
      p.error = "records of two elements in one group";
      break;
    }
    p.groups.back().records.push_back(ev.rec);
    ++p.records;
    if (ev.rec.partial) ++p.partials;
  }
  if (p.error.empty() && open_group) p.error = "last group never ended";
  for (Group& g : p.groups) encode_group(c, g);
  return p;
}

std::vector<MemoryPrediction> predict_run(const MemTable& table, const ref::RunOutcome& out,
                                          bool analysis_mode) {
  std::vector<MemoryPrediction> v;
  if (!analysis_mode || out.error) return v;
  for (unsigned m = 0; m < kNumMems && m < table.size(); ++m) {
    if (!out.mems[m].tested) continue;
    v.push_back(predict_memory(table[m], m, out.algorithm, out.mems[m]));
  }
  return v;
}

// =============================================================================
// Encoder
// =============================================================================
namespace {

void put_bits(std::vector<bool>& out, uint64_t v, unsigned n) {
  for (unsigned i = 0; i < n; ++i) out.push_back((v >> i) & 1u);
}

unsigned symbol_of(const Word& w, unsigned s) {
  return unsigned((w[s / 8] >> ((s % 8) * 8)) & 0xffu);
}

}  // namespace

void compress_syndrome(const Word& syndrome, unsigned width, std::vector<bool>& out) {
  const Word syn = masked(syndrome, width);
  const unsigned symbols = (width + kSymbolBits - 1) / kSymbolBits;
  for (unsigned s = 0; s < symbols; ++s) {
    const unsigned v = symbol_of(syn, s);
    if (v == 0) {
      out.push_back(false);
    } else if ((v & (v - 1)) == 0) {
      out.push_back(true);
      out.push_back(false);
      put_bits(out, unsigned(__builtin_ctz(v)), 3);
    } else {
      out.push_back(true);
      out.push_back(true);
      put_bits(out, v, kSymbolBits);
    }
  }
}

unsigned compressed_bits(const Word& syndrome, unsigned width) {
  std::vector<bool> v;
  compress_syndrome(syndrome, width, v);
  return unsigned(v.size());
}

std::vector<bool> encode_group(const MemCfg& c, Group& g) {
  std::vector<bool> bits;
  put_bits(bits, 0, 1);
  put_bits(bits, g.mem, 5);
  put_bits(bits, g.pass, 4);
  put_bits(bits, g.elem, 6);
  put_bits(bits, g.reads - 1, 3);
  g.syn_bits = 0;
  for (Record& r : g.records) {
    put_bits(bits, 1, 1);
    put_bits(bits, r.partial ? 1 : 0, 1);
    put_bits(bits, r.prow, c.addr_bits - c.col_bits);
    put_bits(bits, r.pcol, c.col_bits);
    put_bits(bits, r.mask, g.reads);
    const size_t before = bits.size();
    compress_syndrome(r.syndrome, c.width, bits);
    r.syn_bits = unsigned(bits.size() - before);
    g.syn_bits += r.syn_bits;
  }
  g.pad_bits = unsigned((4 - bits.size() % 4) % 4);
  put_bits(bits, 0, g.pad_bits);
  g.nibbles = unsigned(bits.size() / 4);
  return bits;
}

std::vector<Nibble> encode_stream(const MemTable& table, std::vector<Group>& groups) {
  std::vector<Nibble> out;
  for (Group& g : groups) {
    const std::vector<bool> bits = encode_group(table.at(g.mem), g);
    for (size_t n = 0; n < bits.size() / 4; ++n) {
      Nibble x;
      for (unsigned b = 0; b < 4; ++b)
        if (bits[n * 4 + b]) x.data |= uint8_t(1u << b);
      x.first = n == 0;
      x.last  = n + 1 == bits.size() / 4;
      out.push_back(x);
    }
  }
  return out;
}

// =============================================================================
// Invariants
// =============================================================================
std::vector<std::string> check_invariants(const MemCfg& c, unsigned mem,
                                          const std::vector<ref::FailRead>& fails,
                                          const std::vector<Group>& groups) {
  using Key = std::tuple<unsigned, unsigned, uint32_t, uint32_t, unsigned>;
  struct Seen {
    Word     syndrome{};
    unsigned records = 0;
  };
  std::vector<std::string> bad;
  auto report = [&](const std::string& s) {
    if (bad.size() < 12) bad.push_back(s);
  };

  std::map<Key, Seen> reads;
  for (const ref::FailRead& f : fails) {
    if (f.mem != mem || f.run != ref::RunKind::MAIN) continue;
    const Key k{f.pass, f.elem, c.phys_row(c.lrow_of(f.laddr)), c.phys_col(c.lcol_of(f.laddr)),
                f.rpos};
    if (reads.count(k)) {
      report("two failing reads with one key in the model");
      continue;
    }
    reads[k].syndrome = f.syndrome;
  }

  std::map<std::pair<unsigned, unsigned>, unsigned> group_count;
  for (const Group& g : groups) {
    if (g.mem != mem) continue;
    if (++group_count[{g.pass, g.elem}] == 2) {
      char buf[96];
      std::snprintf(buf, sizeof buf, "memory %u pass %u element %u: more than one group", mem,
                    g.pass, g.elem);
      report(buf);
    }
    for (const Record& r : g.records) {
      Word expect = zero_word();
      for (unsigned p = 0; p < kMaxReads; ++p) {
        if (!((r.mask >> p) & 1u)) continue;
        auto it = reads.find(Key{g.pass, g.elem, r.prow, r.pcol, p});
        if (it == reads.end()) {
          char buf[160];
          std::snprintf(buf, sizeof buf,
                        "memory %u pass %u element %u row %u col %u read %u: record bit without "
                        "a failing read",
                        mem, g.pass, g.elem, r.prow, r.pcol, p);
          report(buf);
          continue;
        }
        ++it->second.records;
        expect = or_word(expect, it->second.syndrome);
      }
      if (!is_zero(expect) && masked(r.syndrome, c.width) != masked(expect, c.width)) {
        char buf[200];
        std::snprintf(buf, sizeof buf,
                      "memory %u pass %u element %u row %u col %u: syndrome %s, OR of its reads %s",
                      mem, g.pass, g.elem, r.prow, r.pcol, to_hex(r.syndrome, c.width).c_str(),
                      to_hex(expect, c.width).c_str());
        report(buf);
      }
    }
  }

  unsigned lost = 0, doubled = 0;
  for (const auto& kv : reads) {
    if (kv.second.records == 0) {
      if (lost++ < 3) {
        char buf[160];
        std::snprintf(buf, sizeof buf,
                      "memory %u pass %u element %u row %u col %u read %u: failing read in no "
                      "record",
                      mem, std::get<0>(kv.first), std::get<1>(kv.first), std::get<2>(kv.first),
                      std::get<3>(kv.first), std::get<4>(kv.first));
        report(buf);
      }
    } else if (kv.second.records > 1) {
      if (doubled++ < 3) {
        char buf[160];
        std::snprintf(buf, sizeof buf,
                      "memory %u pass %u element %u row %u col %u read %u: failing read in %u "
                      "records",
                      mem, std::get<0>(kv.first), std::get<1>(kv.first), std::get<2>(kv.first),
                      std::get<3>(kv.first), std::get<4>(kv.first), kv.second.records);
        report(buf);
      }
    }
  }
  if (lost > 3) report(std::to_string(lost) + " failing reads in no record");
  if (doubled > 3) report(std::to_string(doubled) + " failing reads in more than one record");
  return bad;
}

// =============================================================================
// Compression ratio
// =============================================================================
void RatioCount::add(const RatioCount& o) {
  fail_reads += o.fail_reads;
  records += o.records;
  stream_bits += o.stream_bits;
  syn_bits += o.syn_bits;
  orig_am += o.orig_am;
  orig_h += o.orig_h;
}

double RatioCount::r_am() const {
  return orig_am ? double(stream_bits - syn_bits) / double(orig_am) : 0.0;
}

double RatioCount::r_h() const { return orig_h ? double(syn_bits) / double(orig_h) : 0.0; }

RatioCount ratio_count(const MemCfg& c, const ref::Algorithm& alg,
                       const std::vector<Group>& groups, uint64_t fail_reads) {
  RatioCount r;
  r.fail_reads = fail_reads;
  for (const Group& g : groups) {
    r.records += g.records.size();
    r.stream_bits += 4ull * g.nibbles;
    r.syn_bits += g.syn_bits;
  }
  const uint64_t march_bits = uint64_t(alg.reads_per_address()) * c.backgrounds();
  r.orig_am = fail_reads * (c.addr_bits + march_bits);
  r.orig_h  = r.records * c.width;
  return r;
}

}  // namespace diag
}  // namespace cm
