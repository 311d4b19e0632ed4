#include "tb_ring.h"

#include "Vmtr_top__Dpi.h"

namespace tb {

void RingLevels::clear_peaks() {
  for (int t = 0; t < kTen; ++t) {
    for (int r = 0; r < 2; ++r) peak[t][r] = level[t][r];
  }
}

RingLevels& ring_levels() {
  static RingLevels levels;
  return levels;
}

}  // namespace tb

// Called by the ring monitor bound to mtr_sched whenever an occupancy changes.
void tb_ring_level(int tenant, int ring, int level) {
  tb::RingLevels& r = tb::ring_levels();
  if (tenant < 0 || tenant >= tb::kTen || ring < 0 || ring > 1) return;
  r.level[tenant][ring] = level;
  if (level > r.peak[tenant][ring]) r.peak[tenant][ring] = level;
}
