#include <algorithm>

#include "mtr_model.h"

namespace mtr {

// ADMM DRAIN

int admm_drain_pick(const std::vector<DrainSlot>& slots, int owner, unsigned reset) {
  int oldest = -1, own = -1;
  for (int s = 0; s < static_cast<int>(slots.size()); ++s) {
    const int tenant = s / ADMM_SLOTS;
    if (slots[s].left <= 0 || ((reset >> tenant) & 1u)) continue;
    if (oldest < 0 || slots[s].since < slots[oldest].since) oldest = s;
    if (tenant == owner && (own < 0 || slots[s].since < slots[own].since)) own = s;
  }
  return own >= 0 ? own : oldest;
}

int admm_drain_count(const std::vector<DrainSlot>& slots, int tenant, int owned, bool reset, int* aslot) {
  int oldest = -1;
  for (int a = 0; a < ADMM_SLOTS; ++a) {
    const int s = tenant * ADMM_SLOTS + a;
    if (slots[s].left > 0 && (oldest < 0 || slots[s].since < slots[oldest].since)) oldest = s;
  }
  if (oldest < 0 || reset) {
    if (aslot != nullptr) *aslot = 0;
    return 0;
  }
  if (aslot != nullptr) *aslot = oldest % ADMM_SLOTS;
  int coming = owned;
  for (int a = 0; a < ADMM_SLOTS; ++a) {
    const int s = tenant * ADMM_SLOTS + a;
    if (s != oldest) coming += slots[s].tile_ops;
  }
  return std::max(0, slots[oldest].left - coming);
}

}  // namespace mtr
