// =============================================================================
// cm_diag_model.h : syndrome CAM, compressor and export stream model
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "cm_mem_cfg.h"
#include "cm_ref_model.h"
#include "cm_stream.h"

namespace cm {
namespace diag {

constexpr unsigned kCamEntries = 16;

// =============================================================================
// CAM
// =============================================================================
// One operation as the comparator hands it on, in issue order
struct CamInput {
  bool     read     = false;
  bool     fail     = false;
  bool     elem_end = false;
  unsigned pass     = 0;
  unsigned elem     = 0;
  unsigned rpos     = 0;
  uint32_t prow     = 0;
  uint32_t pcol     = 0;
  Word     syndrome{};
};

// A closed entry, or the token that ends an element's group
struct CamEvent {
  bool     group_end = false;
  unsigned pass      = 0;
  unsigned elem      = 0;
  Record   rec;
};

class CamModel {
 public:
  // inflight: F, the most reads in flight of the memory (D + 3)
  explicit CamModel(unsigned inflight);

  void step(const CamInput& in);

  const std::vector<CamEvent>& events() const { return events_; }
  unsigned open_entries() const { return unsigned(open_.size()); }
  unsigned full_limit() const { return limit_; }
  unsigned max_open() const { return max_open_; }
  uint64_t hits() const { return hits_; }
  uint64_t full_hits() const { return full_hits_; }   // hits while the CAM is full
  uint64_t partial_closes() const { return partial_closes_; }

 private:
  struct Entry {
    uint32_t prow;
    uint32_t pcol;
    unsigned pass;
    unsigned elem;
    uint32_t mask;
    Word     syndrome;
  };

  void close_oldest(bool partial);

  unsigned limit_;
  std::deque<Entry> open_;
  std::vector<CamEvent> events_;
  bool     element_has_records_ = false;
  unsigned max_open_ = 0;
  uint64_t hits_ = 0;
  uint64_t full_hits_ = 0;
  uint64_t partial_closes_ = 0;
};

// =============================================================================
// Prediction
// =============================================================================
struct MemoryPrediction {
  unsigned              mem = 0;
  std::vector<CamEvent> events;
  std::vector<Group>    groups;   // with the bit accounting of the encoder
  uint64_t              fail_reads = 0;
  uint64_t              records    = 0;
  uint64_t              partials   = 0;
  unsigned              max_open   = 0;
  unsigned              full_limit = 0;
  uint64_t              full_hits  = 0;
  std::string           error;    // inconsistent CAM events
};

// Records of one memory from the model's main-pass operations in order
MemoryPrediction predict_memory(const MemCfg& c, unsigned mem, const ref::Algorithm& alg,
                                const ref::MemRun& run);

// Every tested memory of a run in test order; nothing in production mode
std::vector<MemoryPrediction> predict_run(const MemTable& table, const ref::RunOutcome& out,
                                          bool analysis_mode);

// =============================================================================
// Encoder
// =============================================================================
// Compressed code of one syndrome, first bit sent first
void compress_syndrome(const Word& syndrome, unsigned width, std::vector<bool>& out);
unsigned compressed_bits(const Word& syndrome, unsigned width);

// Bits of one group, padding included; fills the group's bit accounting
std::vector<bool> encode_group(const MemCfg& c, Group& g);

// Nibbles of a sequence of groups with their first and last flags
std::vector<Nibble> encode_stream(const MemTable& table, std::vector<Group>& groups);

// =============================================================================
// Invariants
// =============================================================================
// Every failing main-pass read of the memory in exactly one record of its
// element's group, no record bit without a failing read, one group per
// element, and each record's syndrome equal to the OR of its reads. Returns
// the violations (empty when every rule holds).
std::vector<std::string> check_invariants(const MemCfg& c, unsigned mem,
                                          const std::vector<ref::FailRead>& fails,
                                          const std::vector<Group>& groups);

// =============================================================================
// Compression ratio
// =============================================================================
struct RatioCount {
  uint64_t fail_reads  = 0;
  uint64_t records     = 0;
  uint64_t stream_bits = 0;   // every nibble sent
  uint64_t syn_bits    = 0;   // compressed syndromes
  uint64_t orig_am     = 0;   // address and March syndrome per failing read
  uint64_t orig_h      = 0;   // W per record

  void add(const RatioCount& o);
  double r_am() const;
  double r_h() const;
};

RatioCount ratio_count(const MemCfg& c, const ref::Algorithm& alg,
                       const std::vector<Group>& groups, uint64_t fail_reads);

}  // namespace diag
}  // namespace cm
