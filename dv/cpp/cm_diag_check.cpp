// =============================================================================
// cm_diag_check.cpp : self-check of the diagnosis model, decoder and dictionary
// =============================================================================

#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "cm_diag_model.h"
#include "cm_dictionary.h"
#include "cm_stream.h"

using namespace cm;
using namespace cm::diag;
namespace rm = cm::ref;

namespace {

unsigned g_checks = 0;
unsigned g_fails  = 0;
bool g_verbose    = false;

void check(bool cond, const char* fmt, ...) __attribute__((format(printf, 2, 3)));
void check(bool cond, const char* fmt, ...) {
  ++g_checks;
  if (cond) return;
  ++g_fails;
  va_list ap;
  va_start(ap, fmt);
  std::printf("FAIL ");
  std::vprintf(fmt, ap);
  std::printf("\n");
  va_end(ap);
}

std::string bit_text(const std::vector<bool>& v) {
  std::string s;
  for (bool b : v) s += b ? '1' : '0';
  return s;
}

// =============================================================================
// Compressor codes
// =============================================================================
void check_codes() {
  struct Case {
    unsigned    width;
    unsigned    bit_a;
    int         bit_b;
    const char* code;
  };
  const Case cases[] = {
      {8, 4, -1, "10001"},                                  // one-hot, position 4
      {8, 0, 1, "1111000000"},                              // 0x03 raw
      {16, 15, -1, "0" "10111"},                            // symbol 1 one-hot at 7
      {36, 35, -1, "0000" "10110"},                         // last symbol, bit 3
      {36, 32, 35, "0000" "1110010000"},                    // last symbol 0x09 raw
      {64, 0, 63, "10000" "000000" "10111"},                // first and last symbols
  };
  for (const Case& k : cases) {
    Word w = zero_word();
    set_bit(w, k.bit_a, true);
    if (k.bit_b >= 0) set_bit(w, unsigned(k.bit_b), true);
    std::vector<bool> bits;
    compress_syndrome(w, k.width, bits);
    check(bit_text(bits) == k.code, "code of %s at width %u: %s, expected %s",
          to_hex(w, k.width).c_str(), k.width, bit_text(bits).c_str(), k.code);
    size_t pos = 0;
    Word back;
    std::string why;
    check(decompress_syndrome(bits, pos, k.width, back, why) && back == w && pos == bits.size(),
          "decompression of %s at width %u %s", to_hex(w, k.width).c_str(), k.width, why.c_str());
  }

  // A raw code holding a one-hot value, and a bit above the width, are refused
  std::vector<bool> bad = {true, true, false, false, true, false, false, false, false, false};
  size_t pos = 0;
  Word out;
  std::string why;
  check(!decompress_syndrome(bad, pos, 8, out, why), "raw one-hot symbol refused");
  std::vector<bool> high = {false, false, false, false, true, false, false, false, true};
  pos = 0;
  check(!decompress_syndrome(high, pos, 36, out, why), "syndrome bit above the width refused");
}

// =============================================================================
// Marker and record layout
// =============================================================================
void check_layout() {
  MemTable table(kNumMems);
  table[5] = mem_entry(9, 1, 8);
  Group g;
  g.mem   = 5;
  g.pass  = 3;
  g.elem  = 2;
  g.reads = 2;
  Record r;
  r.partial = true;
  r.prow    = 0x81;      // 8 row bits
  r.pcol    = 1;
  r.mask    = 2;
  set_bit(r.syndrome, 6, true);
  g.records.push_back(r);
  const std::vector<bool> bits = encode_group(table[5], g);
  // type 0, mem 5 (10100), pass 3 (1100), element 2 (010000), reads-1 1 (100),
  // type 1, partial 1, row 0x81 (10000001), col 1, mask 2 (01), one-hot 6 (10011),
  // three bits of padding
  const std::string expect = std::string("0") + "10100" + "1100" + "010000" + "100" + "1" + "1" +
                             "10000001" + "1" + "01" + "10" + "011" + "000";
  check(bit_text(bits) == expect, "group bits %s, expected %s", bit_text(bits).c_str(),
        expect.c_str());
  check(g.pad_bits == 3 && g.nibbles == 10 && g.syn_bits == 5,
        "group accounting: pad %u nibbles %u syndrome %u", g.pad_bits, g.nibbles, g.syn_bits);

  std::vector<Group> one = {g};
  const std::vector<Nibble> n = encode_stream(table, one);
  check(n.size() == 10 && n.front().first && !n.front().last && n.back().last && !n.back().first,
        "framing of one group");
  // First nibble holds bits 0..3 with bit 0 first: 0,1,0,1 -> 0xa
  check(!n.empty() && n[0].data == 0xa, "first nibble 0x%x, expected 0xa", n.empty() ? 0 : n[0].data);
}

// =============================================================================
// Encoder against decoder
// =============================================================================
void check_round_trip() {
  MemTable table(kNumMems);
  table[0]  = mem_entry(8, 0, 8);
  table[2]  = mem_entry(9, 1, 36, 2);
  table[6]  = mem_entry(10, 2, 64, 3);
  table[11] = mem_entry(8, 3, 128);
  table[19] = mem_entry(9, 2, 256, 2);
  table[31] = mem_entry(12, 3, 16, 3);
  table[20] = mem_entry(14, 0, 9);
  Rng rng(0xd1a9ull);
  std::vector<Group> groups;
  const unsigned mems[] = {0, 2, 6, 11, 19, 31, 20};
  for (unsigned n = 0; n < 400; ++n) {
    Group g;
    g.mem   = mems[rng.below(7)];
    const MemCfg& c = table[g.mem];
    g.pass  = rng.below(ref::num_backgrounds(c.width));
    g.elem  = rng.below(64);
    g.reads = 1 + rng.below(8);
    const unsigned records = 1 + rng.below(12);
    for (unsigned k = 0; k < records; ++k) {
      Record r;
      r.partial = rng.chance(30);
      r.prow    = rng.below(c.rows());
      r.pcol    = rng.below(c.cols());
      r.mask    = 1 + rng.below((1u << g.reads) - 1);
      switch (rng.below(4)) {
        case 0:  set_bit(r.syndrome, rng.below(c.width), true); break;
        case 1:  r.syndrome = rng.word(c.width); break;
        case 2:  r.syndrome = masked(Word{~0ull, ~0ull, ~0ull, ~0ull}, c.width); break;
        default:
          for (unsigned b = 0; b < 3; ++b) set_bit(r.syndrome, rng.below(c.width), true);
      }
      if (is_zero(r.syndrome)) set_bit(r.syndrome, 0, true);
      g.records.push_back(r);
    }
    groups.push_back(g);
  }
  std::vector<Group> sent = groups;
  const std::vector<Nibble> stream = encode_stream(table, sent);
  StreamDecoder dec(table);
  dec.push(stream);
  check(dec.errors().empty(), "round trip: decoder errors (%s)",
        dec.errors().empty() ? "" : dec.errors().front().c_str());
  check(dec.groups().size() == sent.size(), "round trip: %zu groups, sent %zu", dec.groups().size(),
        sent.size());
  unsigned bad = 0;
  for (size_t i = 0; i < std::min(sent.size(), dec.groups().size()); ++i) {
    const Group& a = sent[i];
    const Group& b = dec.groups()[i];
    bool same = a.mem == b.mem && a.pass == b.pass && a.elem == b.elem && a.reads == b.reads &&
                a.records.size() == b.records.size() && a.nibbles == b.nibbles &&
                a.syn_bits == b.syn_bits && a.pad_bits == b.pad_bits;
    for (size_t k = 0; same && k < a.records.size(); ++k)
      same = a.records[k].same_content(b.records[k]) &&
             a.records[k].syn_bits == b.records[k].syn_bits;
    if (!same) ++bad;
  }
  check(bad == 0, "round trip: %u groups differ", bad);
  check(dec.dropped_groups() == 0 && dec.stray_nibbles() == 0, "round trip: nothing dropped");

  // A group cut after three nibbles is dropped at the next first nibble, and
  // a nibble outside every group is counted
  StreamDecoder cut(table);
  std::vector<Group> two = {groups[0], groups[1]};
  const std::vector<Nibble> s2 = encode_stream(table, two);
  const size_t first_len = two[0].nibbles;
  for (size_t i = 0; i < 3; ++i) cut.push(s2[i]);
  cut.push(Nibble{5, false, false});
  for (size_t i = first_len; i < s2.size(); ++i) cut.push(s2[i]);
  cut.push(Nibble{3, false, true});
  check(cut.dropped_groups() == 1 && cut.dropped_nibbles() == 4, "cut group dropped (%u, %u nibbles)",
        cut.dropped_groups(), cut.dropped_nibbles());
  check(cut.groups().size() == 1 && cut.groups()[0].records.size() == two[1].records.size(),
        "group after the cut kept");
  check(cut.stray_nibbles() == 1, "stray nibble counted (%u)", cut.stray_nibbles());

  // Four bits of padding are refused
  std::vector<Group> padded = {groups[2]};
  std::vector<Nibble> s3 = encode_stream(table, padded);
  s3.back().last = false;
  s3.push_back(Nibble{0, false, true});
  StreamDecoder pad(table);
  pad.push(s3);
  check(pad.groups().empty() && pad.errors().size() == 1, "four bits of padding refused");
}

// =============================================================================
// CAM
// =============================================================================
CamInput fail_at(unsigned pass, unsigned elem, unsigned rpos, uint32_t row, unsigned bit) {
  CamInput in;
  in.read = in.fail = true;
  in.pass = pass;
  in.elem = elem;
  in.rpos = rpos;
  in.prow = row;
  set_bit(in.syndrome, bit, true);
  return in;
}

CamInput end_of(unsigned pass, unsigned elem) {
  CamInput in;
  in.elem_end = true;
  in.pass     = pass;
  in.elem     = elem;
  return in;
}

void check_cam() {
  // Two fails of one address in one element merge
  {
    CamModel cam(6);
    cam.step(fail_at(0, 1, 0, 7, 3));
    cam.step(fail_at(0, 1, 1, 7, 5));
    cam.step(end_of(0, 1));
    const auto& ev = cam.events();
    check(ev.size() == 2 && !ev[0].group_end && ev[0].rec.mask == 3 && !ev[0].rec.partial &&
              get_bit(ev[0].rec.syndrome, 3) && get_bit(ev[0].rec.syndrome, 5) && ev[1].group_end,
          "merge of two reads of one address");
  }
  // Full at 16 - F open entries: the oldest closes partial on a miss only
  {
    CamModel cam(6);
    check(cam.full_limit() == 10, "limit %u for F = 6", cam.full_limit());
    for (uint32_t a = 0; a < 10; ++a) cam.step(fail_at(2, 3, 0, a, 0));
    cam.step(fail_at(2, 3, 1, 4, 1));    // hit while full
    check(cam.events().empty(), "a hit in a full CAM closes nothing");
    cam.step(fail_at(2, 3, 0, 10, 0));   // miss: closes address 0
    cam.step(fail_at(2, 3, 0, 11, 0));   // miss: closes address 1
    cam.step(end_of(2, 3));
    const auto& ev = cam.events();
    bool ok = ev.size() == 13;
    for (size_t i = 0; ok && i < 12; ++i) {
      ok = !ev[i].group_end && ev[i].rec.prow == uint32_t(i) && ev[i].rec.partial == (i < 2);
    }
    ok = ok && ev[12].group_end && ev[12].pass == 2 && ev[12].elem == 3;
    ok = ok && ev[4].rec.mask == 3;
    check(ok, "partial closes in allocation order, then the rest at the element end");
  }
  // No group for an element without fails; the next element starts empty
  {
    CamModel cam(11);
    check(cam.full_limit() == 5, "limit %u for F = 11", cam.full_limit());
    cam.step(end_of(0, 0));
    for (uint32_t a = 0; a < 7; ++a) cam.step(fail_at(0, 1, 0, 100 - a, 2));
    cam.step(end_of(0, 1));
    cam.step(fail_at(0, 2, 0, 100, 2));
    cam.step(end_of(0, 2));
    const auto& ev = cam.events();
    check(ev.size() == 10 && ev[0].rec.prow == 100 && ev[0].rec.partial && ev[1].rec.partial &&
              !ev[2].rec.partial && ev[7].group_end && ev[8].rec.prow == 100 && !ev[8].rec.partial &&
              ev[9].group_end && ev[9].elem == 2,
          "element boundaries and limit 5");
  }
}

// =============================================================================
// Dictionary and model on single faults
// =============================================================================
struct Placement {
  DictType type;
  Relation rel;
};

Fault place(const MemCfg& c, DictType t, Relation rel, uint32_t laddr, unsigned vi, unsigned ai) {
  const CellRef v = cell_of(c, laddr, vi);
  CellRef a = cell_of(c, laddr, ai);
  if (rel == Relation::LOWER) a = cell_of(c, laddr - 1, ai);
  if (rel == Relation::HIGHER) a = cell_of(c, laddr + 1, ai);
  return diag::make_fault(t, v, a);
}

void check_dictionary(const char* name, const rm::Algorithm& alg, bool use_store) {
  const uint32_t pause = 200;
  Dictionary dict(alg, pause);
  check(dict.ok(), "%s dictionary: %s", name, dict.error().c_str());
  if (g_verbose) std::printf("%s", dict.describe(8, 1, 2).c_str());

  MemTable table = test_table();
  const unsigned mems[] = {0, 2, 11};
  Rng rng(0x5eed0ull + alg.elements.size());
  std::map<std::string, unsigned> classes;
  unsigned runs = 0, exact = 0, singles = 0;
  for (unsigned mem : mems) {
    const MemCfg& c = table[mem];
    for (unsigned t = 0; t < kDictTypes; ++t)
      for (unsigned r = 0; r < unsigned(Relation::COUNT); ++r) {
        const DictType dt = DictType(t);
        if (is_coupling(dt) == (Relation(r) == Relation::NONE)) continue;
        const uint32_t laddr = 1 + rng.below(c.words() - 2);
        const unsigned vi = rng.below(c.width);
        unsigned ai = rng.below(c.width);
        if (Relation(r) == Relation::SAME_WORD && ai == vi) ai = (vi + 1) % c.width;
        const Fault f = place(c, dt, Relation(r), laddr, vi, ai);
        DictType ct;
        Relation cr;
        check(classify_fault(c, f, ct, cr) && ct == dt && cr == Relation(r),
              "classification of %s", f.describe().c_str());

        const uint64_t seed = 0x1234ull * (runs + 1) + mem;
        MacroModel dut(c, seed);
        MacroModel probe(c, seed);
        dut.add_fault(f);
        probe.add_fault(f);
        for (uint64_t k = 0; k < rm::RunHooks().pre_idle; ++k) probe.idle_cycle();
        const bool sv = probe.cell(f.victim);
        const bool sa = is_coupling(dt) ? probe.cell(f.aggressor) : false;

        rm::RunCfg cfg;
        cfg.analysis_mode = true;
        cfg.use_store     = use_store;
        cfg.ucode         = rm::encode_program(alg);
        cfg.repair_en     = false;
        cfg.mem_en        = 1u << mem;
        cfg.pause_len     = pause;
        std::vector<MacroModel*> macros(kNumMems, nullptr);
        macros[mem] = &dut;
        rm::RefModel model(table);
        const rm::RunOutcome out = model.run(cfg, macros);
        ++runs;

        const std::vector<MemoryPrediction> pred = predict_run(table, out, true);
        if (pred.size() != 1) {
          check(false, "%s: one memory predicted", name);
          continue;
        }
        check(pred[0].error.empty(), "%s: CAM events %s", name, pred[0].error.c_str());
        const std::vector<std::string> inv =
            check_invariants(c, mem, out.mems[mem].fails, pred[0].groups);
        check(inv.empty(), "%s %s: invariant %s", name, f.describe().c_str(),
              inv.empty() ? "" : inv.front().c_str());

        std::vector<Group> sent = pred[0].groups;
        StreamDecoder dec(table);
        dec.push(encode_stream(table, sent));
        const std::vector<MapCell> map = fault_map(table, dict, dec.groups());

        // Dictionary prediction against the model's run
        const std::vector<PassPattern> expect = dict.predict(dt, Relation(r), c.width, vi, ai, sv, sa);
        std::vector<PassPattern> seen(expect.size());
        for (const MapCell& m : map)
          if (m.prow == f.victim.prow && m.pcol == f.victim.pcol && m.io == vi) seen = m.observed;
        bool same = true;
        for (size_t k = 0; k < expect.size(); ++k) same = same && expect[k] == seen[k];
        check(same, "%s memory %u %s (%s): dictionary pattern differs from the model run", name,
              mem, f.describe().c_str(), relation_name(Relation(r)));
        if (!same && g_verbose)
          for (size_t k = 0; k < expect.size(); ++k)
            std::printf("  pass %zu dictionary %s, run %s\n", k, pattern_text(expect[k]).c_str(),
                        pattern_text(seen[k]).c_str());

        const Resolution res = compare_map(table, map, {Injected{mem, f}}, out.mems[mem].fails);
        check(res.extra == 0, "%s %s: %u extra map cells", name, f.describe().c_str(), res.extra);
        if (res.detected) {
          check(res.classified == 1, "%s %s: %s", name, f.describe().c_str(),
                res.misses.empty() ? "" : res.misses.front().c_str());
          ++exact;
          singles += res.singletons;
        }
        for (const auto& kv : res.classes) classes[kv.first] += kv.second;
      }
  }
  std::printf("%s: %u single-fault runs, %u detected and classified, %u to one type\n", name, runs,
              exact, singles);
  if (g_verbose)
    for (const auto& kv : classes) std::printf("  %-40s %u\n", kv.first.c_str(), kv.second);
}

// =============================================================================
// Invariant checker
// =============================================================================
void check_invariant_checker() {
  MemTable table = test_table();
  const unsigned mem = 2;
  const MemCfg& c = table[mem];
  MacroModel dut(c, 77);
  dut.add_fault(Fault::stuck(cell_of(c, 40, 3), 1));
  dut.add_fault(Fault::stuck(cell_of(c, 41, 3), 0));
  rm::RunCfg cfg;
  cfg.analysis_mode = true;
  cfg.repair_en     = false;
  cfg.mem_en        = 1u << mem;
  std::vector<MacroModel*> macros(kNumMems, nullptr);
  macros[mem] = &dut;
  const rm::RunOutcome out = rm::RefModel(table).run(cfg, macros);
  const std::vector<MemoryPrediction> pred = predict_run(table, out, true);
  if (pred.size() != 1 || pred[0].groups.size() < 2) {
    check(false, "invariant checker: model gives groups");
    return;
  }
  const std::vector<rm::FailRead>& fails = out.mems[mem].fails;
  check(check_invariants(c, mem, fails, pred[0].groups).empty(), "model groups keep the invariants");

  std::vector<Group> lost = pred[0].groups;
  lost[1].records.pop_back();
  check(!check_invariants(c, mem, fails, lost).empty(), "a lost record is found");
  std::vector<Group> twice = pred[0].groups;
  twice[0].records.push_back(twice[0].records[0]);
  check(!check_invariants(c, mem, fails, twice).empty(), "a duplicated record is found");
  std::vector<Group> bent = pred[0].groups;
  set_bit(bent[0].records[0].syndrome, 7, !get_bit(bent[0].records[0].syndrome, 7));
  check(!check_invariants(c, mem, fails, bent).empty(), "a wrong syndrome is found");
  std::vector<Group> moved = pred[0].groups;
  moved[0].records[0].mask ^= 1u;
  check(!check_invariants(c, mem, fails, moved).empty(), "a wrong read mask is found");
}

}  // namespace

int main(int argc, char** argv) {
  for (int i = 1; i < argc; ++i)
    if (!std::strcmp(argv[i], "-v")) g_verbose = true;
  check_codes();
  check_layout();
  check_round_trip();
  check_cam();
  check_invariant_checker();
  check_dictionary("March C-", rm::march_c_minus(), false);
  check_dictionary("fault analysis", rm::fault_analysis_algorithm(), true);
  std::printf("%u checks, %u failed\n", g_checks, g_fails);
  return g_fails ? 1 : 0;
}
