#include <algorithm>

#include "mtr_model.h"

namespace mtr {

// DRAIN TERM

uint32_t drain_term(const Sizes&, const Desc& d, const TenantCfg& cfg) {
  if (d.type != JOB_UL) return 0;
  if (d.kind == KIND_AUTO) {
    const int share = std::min(job_groups(d, cfg), cfg.admm_budget);
    return static_cast<uint32_t>(std::min(12 * cfg.prbs_per_group() * share, d.nvec()));
  }
  if (d.kind != KIND_ADMM) return 0;
  const std::vector<int> v = job_batches(d, cfg);
  const size_t n = v.size();
  std::vector<int> sorted = v;
  std::sort(sorted.begin(), sorted.end(), [](int a, int b) { return a > b; });
  uint32_t term = static_cast<uint32_t>(sorted[0] + (n > 1 ? sorted[1] : 0));
  for (size_t i = 0; i + 2 < n; ++i) {
    if (v[i + 1] < v[i]) term += static_cast<uint32_t>(v[i]);
  }
  return term;
}

// DRAIN OFFER

int drain_offer(const DrainOfferState& s) {
  if (s.in_reset || s.count <= 0 || s.hold_pending || s.item_now || s.item_before || s.batch_ready) return 0;
  if (!s.judged) return 0;
  if (!s.size_short && (s.same_job_free || s.room_alone)) return 0;
  return s.count;
}

}  // namespace mtr
