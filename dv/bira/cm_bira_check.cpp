// =============================================================================
// cm_bira_check.cpp : exhaustive allocator self-check, no RTL
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "cm_bira_model.h"

int main(int argc, char** argv) {
  using namespace bira;
  uint64_t stats = 0;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--stats") && i + 1 < argc) stats = std::strtoull(argv[++i], nullptr, 0);
  }

  std::string report;
  int failures = alloc_selfcheck(report);
  std::printf("%s alloc_selfcheck:\n%s", failures ? "FAIL" : "PASS", report.c_str());

  // Generator mix: repairable share and read counts per shape
  if (stats) {
    struct Count {
      uint64_t maps = 0, repairable = 0, reads = 0, max_reads = 0;
    };
    std::map<std::string, Count> per_shape;
    for (uint64_t i = 0; i < stats; i++) {
      FaultMap map = random_map(1000003ull + i);
      Count& c     = per_shape[map.shape.name];
      c.maps++;
      c.repairable += exhaustive(map).repairable ? 1 : 0;
      uint64_t n = all_reads(map, map.seed, nullptr).size();
      c.reads += n;
      if (n > c.max_reads) c.max_reads = n;
    }
    for (auto& kv : per_shape) {
      std::printf("  %-10s %6llu maps, %6llu repairable, %8.0f failing reads per map, %llu at most\n",
                  kv.first.c_str(), static_cast<unsigned long long>(kv.second.maps),
                  static_cast<unsigned long long>(kv.second.repairable),
                  double(kv.second.reads) / double(kv.second.maps),
                  static_cast<unsigned long long>(kv.second.max_reads));
    }
  }
  std::printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
