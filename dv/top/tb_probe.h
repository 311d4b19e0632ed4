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

// Cycles of the setting sampling instants that the bound probes see.
enum InstantKind { kInstantPush = 0, kInstantHeader = 1, kInstantDlFirst = 2, kInstantEstStart = 3 };

struct Instant {
  uint64_t cycle = 0;
  int kind = 0;
  int tenant = 0;
  int info = 0;  // job id of a DL vector or an EST job
};

struct InstantLog {
  const Env* env = nullptr;  // cycle source; nothing is logged while it is unset
  std::vector<Instant> seen;
  // First instant of kind and tenant at or after cycle, nullptr when none.
  const Instant* first(int kind, int tenant, uint64_t from) const;
};

InstantLog& instant_log();

}  // namespace tb
