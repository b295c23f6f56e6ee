// =============================================================================
// cm_bira_refmodel.cpp : reference analyzer result on one fault map
// =============================================================================

#include "cm_bira_model.h"
#include "cm_ref_model.h"

namespace bira {

RefResult reference_analysis(const FaultMap& map, const std::vector<FailRead>& reads) {
  const Shape& sh = map.shape;
  const cm::MemCfg c = cm::mem_entry(sh.addr_bits, sh.col_bits, sh.width, sh.latency, sh.stages,
                                     sh.row_swap, sh.row_xor, sh.col_xor, sh.name.c_str());

  std::vector<cm::ref::FailRead> fails;
  for (const FailRead& r : reads) {
    cm::ref::FailRead f;
    f.run   = cm::ref::RunKind(unsigned(r.run));
    f.pass  = r.bkg;
    f.elem  = r.elem;
    f.laddr = r.laddr;
    f.prow  = r.prow;
    f.pcol  = sh.phys_mux(r.laddr & (sh.muxes() - 1));
    for (unsigned io : r.ios) f.syndrome[io / 64] |= 1ull << (io % 64);
    fails.push_back(f);
  }

  const cm::ref::AnalysisResult a = cm::ref::analyze_memory(c, fails);
  RefResult out;
  out.repairable = a.repairable;
  out.bad_spares = a.bad_spares;
  out.reason     = a.reason;
  for (unsigned k = 0; k < 2; k++) {
    out.row_used |= a.row_used[k] ? 1u << k : 0u;
    out.row[k]    = a.row[k];
    out.io_used  |= a.io_used[k] ? 1u << k : 0u;
    out.io[k]     = a.io[k];
  }
  return out;
}

}  // namespace bira
