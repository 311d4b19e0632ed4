#pragma once

#include "tb_env.h"

namespace tb {

// Ingress ring occupancy per tenant as the scheduler sees it (io_sch_avail, io_sch_lavail).
struct RingLevels {
  int level[kTen][2] = {};
  int peak[kTen][2] = {};
  void clear_peaks();
};

RingLevels& ring_levels();

}  // namespace tb
