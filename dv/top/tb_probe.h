#pragma once

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

// Ingress ring occupancy per tenant as the scheduler sees it (io_sch_avail, io_sch_lavail).
struct RingLevels {
  int level[kTen][2] = {};
  int peak[kTen][2] = {};
  void clear_peaks();
};

RingLevels& ring_levels();

// Every batch choice of the scheduler, from its bound checker.
struct Choice {
  uint64_t cycle = 0;
  int tenant = 0;
  bool reserved = false;
  int cost = 0;
  int deficit_before = 0;
};

struct ChoiceLog {
  const Env* env = nullptr;  // cycle source, set by the test that reads the log
  std::vector<Choice> choices;
};

ChoiceLog& choice_log();

}  // namespace tb
